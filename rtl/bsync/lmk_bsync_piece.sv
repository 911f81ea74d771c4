// Cuts the prompt of a synchronized slot into bits on the bit grid.
module lmk_bsync_piece
  import lmk_pkg::*;
  import lmk_bsync_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t                  entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  state_t                  state_i,        // state before the dump
    input  logic                    use_i,
    input  logic                    declared_i,     // the dump declares an edge at its own start
    input  logic                    contiguous_i,
    input  logic        [ MS_W-1:0] end_pos_i,      // position of the dump's end in the bit
    input  logic        [ MS_W-1:0] start_pos_i,    // position of its start
    input  logic                    at_start_i,     // start_pos_i is 0
    input  logic                    second_half_i,  // start_pos_i is 10 or more
    input  logic signed [SUM_W-1:0] piece_i,        // P, meander removed
    input  logic signed [SUM_W-1:0] tail_i,         // P minus the partial, meander removed
    output state_t                  state_o,
    output bit_t                    bit_o
);

  logic                    synced;
  logic                    glo;
  logic        [ MS_W-1:0] end_pos;
  logic        [ MS_W-1:0] start_pos;
  logic        [   MS_W:0] reach;
  logic                    length_ok;
  logic                    split;
  logic                    cross_edge;
  logic                    cross_mid;
  logic                    broken;
  logic                    start;
  logic                    second_half;
  logic                    at_start;
  logic signed [SUM_W-1:0] added;
  logic signed [SUM_W-1:0] added_first;
  logic signed [SUM_W-1:0] sum_first;
  logic signed [SUM_W-1:0] sum_next;
  logic                    good;

  assign synced = use_i && (state_i.stage == STAGE_SYNC);
  assign glo = state_i.band == BAND_GLO;

  // POSITION IN THE BIT
  assign length_ok = (entry_i.int_len != '0) && (entry_i.int_len <= LEN_W'(MS_IN_BIT));
  assign end_pos = end_pos_i;
  assign start_pos = start_pos_i;
  assign reach = {1'b0, start_pos} + {1'b0, entry_i.int_len};

  assign split = glo && at_start_i && (entry_i.int_len == LEN_W'(MS_IN_BIT)) &&
                 entry_i.partial_valid;
  assign cross_edge = reach > (MS_W + 1)'(MS_IN_BIT);
  assign cross_mid = glo && (start_pos < MS_W'(HALF_BIT)) && (reach > (MS_W + 1)'(HALF_BIT)) &&
                     !split;
  assign broken = synced && (!contiguous_i || entry_i.invalid || !length_ok || cross_edge ||
                             cross_mid);
  assign start = synced && !broken && at_start_i;

  // MEANDER-REMOVED PIECES
  assign second_half = second_half_i;

  // The sums restart on every piece at the bit start. A broken bit is never sent, so its sums
  // need no care.
  assign at_start = at_start_i;
  assign added = sum_select(state_i.sum_last, piece_i, 1'b0);
  assign added_first = sum_select(state_i.sum_first, entry_i.prompt, 1'b0);

  always_comb begin
    sum_first = at_start ? '0 : state_i.sum_first;
    sum_next  = at_start ? '0 : state_i.sum_last;
    if (!glo || second_half) begin
      sum_next = at_start ? piece_i : added;
    end else if (split) begin
      sum_first = entry_i.prompt_partial;
      sum_next  = tail_i;
    end else begin
      sum_first = at_start ? piece_i : added_first;
    end
  end

  assign good = broken ? 1'b0 : (start ? 1'b1 : state_i.good);

  // NEXT STATE
  // The declaring dump is a contiguous 1 ms piece, so it starts the first bit with its own
  // prompt, in the first half for GLONASS, whatever the grid before it said.
  always_comb begin
    state_o = state_i;
    if (synced) begin
      state_o.good = good;
      state_o.sum_first = sum_first;
      state_o.sum_last = sum_next;
    end else if (declared_i) begin
      state_o.good = 1'b1;
      state_o.sum_first = glo ? entry_i.prompt : '0;
      state_o.sum_last = glo ? '0 : entry_i.prompt;
    end
    if ((start || declared_i) && state_i.count == '0) begin
      state_o.batch_epoch = state_i.last_epoch;
      state_o.batch_time  = state_i.last_time;
    end
  end

  assign bit_o.broken = broken;
  assign bit_o.done = synced && !broken && good && (end_pos == '0);
  assign bit_o.sum_first = sum_first;
  assign bit_o.sum_last = sum_next;

endmodule
