// Scale and time-mark search of a bit that ended.
module lmk_bsync_soft
  import lmk_pkg::*;
  import lmk_bsync_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t                  entry_i,        // only the epoch is needed
    // verilator lint_on UNUSEDSIGNAL
    input  state_t                  state_i,
    input  bit_t                    bit_i,
    input  logic   [MARK_CNT_W-1:0] mark_errors_i,
    output state_t                  state_o,
    output logic   [     EXP_W-1:0] scale_o,        // exponent of this bit's soft values
    output logic                    mark_o          // time mark found
);

  logic                  glo;
  logic [     EXP_W-1:0] lead_first;
  logic [     EXP_W-1:0] scale;
  logic [     EXP_W-1:0] target_scale;
  logic                  hard_first;
  logic                  hard_last;
  logic [  MARK_LEN-1:0] window;
  logic [MARK_CNT_W-1:0] fill;
  logic [MARK_CNT_W-1:0] errors;
  logic                  normal;
  logic                  inverted;
  logic                  found;

  assign glo = state_i.band == BAND_GLO;

  // SCALE
  assign lead_first = lead(bit_i.sum_first);
  assign target_scale = lead(bit_i.sum_last);
  assign scale = state_i.scale_set ? state_i.scale : (glo ? lead_first : target_scale);
  assign scale_o = scale;

  // TIME MARK
  // The raw second half is the negated meander-removed sum.
  assign hard_first = !bit_i.sum_first[SUM_W-1];
  assign hard_last = bit_i.sum_last[SUM_W-1] || (bit_i.sum_last == '0);
  assign window = {state_i.window[MARK_LEN-3:0], hard_first, hard_last};
  assign fill = (state_i.fill >= MARK_CNT_W'(MARK_LEN - 2)) ? MARK_CNT_W'(MARK_LEN)
                                                           : state_i.fill + MARK_CNT_W'(2);
  assign errors = ones(window ^ TIME_MARK);
  assign normal = errors <= mark_errors_i;
  assign inverted = !normal && (MARK_CNT_W'(MARK_LEN) - errors <= mark_errors_i);
  assign found = bit_i.done && glo && (fill == MARK_CNT_W'(MARK_LEN)) && (normal || inverted);

  // NEXT STATE
  always_comb begin
    state_o = state_i;
    if (bit_i.broken) begin
      state_o.fill = '0;
    end else if (bit_i.done) begin
      state_o.scale_set = 1'b1;
      if (target_scale > scale) begin
        state_o.scale = scale + 1'b1;
      end else if (target_scale < scale) begin
        state_o.scale = scale - 1'b1;
      end else begin
        state_o.scale = scale;
      end
      if (glo) begin
        state_o.window = window;
        state_o.fill   = found ? '0 : fill;
      end
      if (found) begin
        state_o.mark_epoch = entry_i.epoch;
        state_o.mark_count = (state_i.mark_count == '1) ? state_i.mark_count
                                                        : state_i.mark_count + 1'b1;
        state_o.mark_inverted = inverted;
        state_o.mark_errors = normal ? errors : MARK_CNT_W'(MARK_LEN) - errors;
      end
    end
  end

  assign mark_o = found;

endmodule
