// Block decision, block time, TIC match and the skip advance of the served slot.
module lmk_corr_block
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_corr_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         at_start_i,
    input  logic                         at_decide_i,
    input  logic                         at_tic_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_load_t                    act_i,  // slot fields are not used here
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  BLOCK_W-1:0] bus_block_i,
    input  logic         [   TIME_W-1:0] sample_count_i,
    input  tic_t                         tic_i,
    input  logic [2:0][EPOCH_W-1:0]      rate_target_less_i,  // target less 0, 1 and 2
    input  logic [2:0][EPOCH_W-1:0]      mode_target_less_i,
    input  corr_nco_t                    nco_i,
    input  ctx_event_t                   events_i,
    output corr_op_e                     op_d_o,
    output status_code_e                 status_d_o,
    output logic                         start_d_o,
    output corr_op_e                     op_o,
    output status_code_e                 status_o,
    output logic         [  BLOCK_W-1:0] block_o,
    output logic         [   TIME_W-1:0] block_time_o,   // input sample of the block's first sample
    output logic                         tic_hit_o,
    output logic [SAMPLE_INDEX_W-1:0]    tic_index_o,
    output logic         [         15:0] tic_number_o,
    output logic                         skip_apply_o,   // skip_state_o replaces the NCO state
    output corr_nco_t                    skip_state_o,
    output ctx_event_t                   skip_events_o
);

  `include "lmk_assert.svh"

  localparam int unsigned SKIP_PROD_W = FRAC_W + SKIP_W + 6;
  localparam int unsigned SKIP_CHIP_W = SKIP_PROD_W - FRAC_W + 2;  // chip plus whole chips
  localparam logic [BLOCK_W-1:0] SKIP_MAX = BLOCK_W'(64);
  localparam int unsigned COUNT_HI_W = TIME_W - BLOCK_W;
  localparam int unsigned COUNT_PIECES = 3;
  localparam int unsigned COUNT_PIECE_W = COUNT_HI_W / COUNT_PIECES;

  band_e band;
  assign band = act_i.ctx.param.band;

  // BLOCK DECISION
  logic [BLOCK_W-1:0] bus_block_q;
  logic [BLOCK_W-1:0] block_diff;
  logic               is_running;
  logic               is_armed;
  corr_op_e           op_q;
  status_code_e       status_q;
  logic [ SKIP_W-1:0] skip_blocks_q;

  assign is_running = act_i.valid && (act_i.state == SLOT_RUNNING);
  assign is_armed = act_i.valid && (act_i.state == SLOT_ARMED);
  assign block_diff = bus_block_q - (is_armed ? act_i.ctx.param.start_block
                                              : act_i.ctx.ctrl.next_block);

  always_comb begin
    op_d_o = OP_NONE;
    status_d_o = STATUS_NONE;
    start_d_o = 1'b0;
    if (act_i.valid && act_i.fault_report) begin
      op_d_o = OP_STATUS;
      status_d_o = STATUS_FAULT;
    end else if ((is_running || is_armed) && act_i.disable_req) begin
      op_d_o = OP_STATUS;
      status_d_o = STATUS_DISABLED;
    end else if (is_running || is_armed) begin
      if (block_diff[BLOCK_W-1]) begin
        op_d_o = OP_WAIT;
      end else if (block_diff == '0) begin
        op_d_o = OP_PROCESS;
        start_d_o = is_armed;
      end else if (is_armed) begin
        op_d_o = OP_STATUS;
        status_d_o = STATUS_START_MISSED;
      end else if (block_diff <= SKIP_MAX) begin
        op_d_o = OP_SKIP;
      end else begin
        op_d_o = OP_STATUS;
        status_d_o = STATUS_RESYNC_LOST;
      end
    end
  end

  // BLOCK TIME AND TIC
  // The bus block and the sample count are registered on cycle 0 and the decision is taken on
  // cycle 1. The full block index is the latest count whose low half is the bus block, and the
  // TIC is compared with it on cycle 2.
  // The high half is decremented in three pieces, each borrowing from the zero flags of the pieces
  // below it that are taken on cycle 0, so no borrow runs through all 48 bits in one cycle.
  logic [        TIME_W-1:0] band_count;
  logic [        TIME_W-1:0] band_count_q;
  logic [    COUNT_HI_W-1:0] count_hi;
  logic [    COUNT_HI_W-1:0] count_hi_dec;
  logic [  COUNT_PIECES-1:0] piece_borrow;
  logic [  COUNT_PIECES-1:0] piece_borrow_q;  // bit k: the pieces below piece k are all zero
  logic                      block_borrow;
  logic [        TIME_W-1:0] full_block_q;
  logic                      tic_active_q;
  logic [        TIME_W-1:0] tic_block_q;
  logic                      tic_hit_q;
  logic [SAMPLE_INDEX_W-1:0] tic_index_q;
  logic [              15:0] tic_number_q;

  assign band_count = (band == BAND_GLO) ? (sample_count_i >> 7) : (sample_count_i >> 8);
  assign count_hi = band_count_q[TIME_W-1:BLOCK_W];
  assign block_borrow = band_count_q[BLOCK_W-1:0] < bus_block_q;

  always_comb begin
    logic below_zero;
    below_zero = 1'b1;
    for (int k = 0; k < COUNT_PIECES; k++) begin
      piece_borrow[k] = below_zero;
      below_zero = below_zero && (band_count[BLOCK_W+k*COUNT_PIECE_W+:COUNT_PIECE_W] == '0);
    end
  end

  always_comb begin
    for (int k = 0; k < COUNT_PIECES; k++) begin
      count_hi_dec[k*COUNT_PIECE_W+:COUNT_PIECE_W] = count_hi[k*COUNT_PIECE_W+:COUNT_PIECE_W]
                                                  - COUNT_PIECE_W'(piece_borrow_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_block_q <= '0;
      band_count_q <= '0;
      piece_borrow_q <= '0;
      op_q <= OP_NONE;
      status_q <= STATUS_NONE;
      skip_blocks_q <= '0;
      full_block_q <= '0;
      tic_active_q <= 1'b0;
      tic_block_q <= '0;
      tic_index_q <= '0;
      tic_number_q <= '0;
      tic_hit_q <= 1'b0;
    end else begin
      if (at_start_i) begin
        bus_block_q <= bus_block_i;
        band_count_q <= band_count;
        piece_borrow_q <= piece_borrow;
        op_q <= OP_NONE;
      end
      if (at_decide_i) begin
        op_q <= op_d_o;
        status_q <= status_d_o;
        skip_blocks_q <= SKIP_W'(block_diff) + 1'b1;
        full_block_q <= {block_borrow ? count_hi_dec : count_hi, bus_block_q};
        tic_active_q <= tic_i.active;
        tic_block_q <= (band == BAND_GLO) ? (tic_i.sample >> 7) : (tic_i.sample >> 8);
        tic_index_q <= (band == BAND_GLO) ? tic_i.sample[6:1] : tic_i.sample[7:2];
        tic_number_q <= tic_i.number;
      end
      if (at_tic_i) begin
        tic_hit_q <= tic_active_q && (tic_block_q == full_block_q);
      end
    end
  end

  assign op_o = op_q;
  assign status_o = status_q;
  assign block_o = bus_block_q;
  assign block_time_o = (band == BAND_GLO) ? (full_block_q << 7) : (full_block_q << 8);
  assign tic_hit_o = tic_hit_q;
  assign tic_index_o = tic_index_q;
  assign tic_number_o = tic_number_q;

  // SKIP ADVANCE
  // One operation per step: the products by shift and add over the seven bits of the block
  // count, the fraction and carrier sums with the late rule flags, the chip sum, the advance, and
  // the epoch raise with the late rule. The 64-bit carrier sums add their high halves a step
  // after the low halves, so the product takes one more step to settle.
  localparam int unsigned STEP_CNT_W = 4;
  localparam int unsigned WHOLE_W = SKIP_PROD_W - FRAC_W + 1;
  localparam logic [STEP_CNT_W-1:0] STEP_LOAD = STEP_CNT_W'(0);
  localparam logic [STEP_CNT_W-1:0] STEP_FRAC = STEP_CNT_W'(SKIP_W + 2);
  localparam logic [STEP_CNT_W-1:0] STEP_CHIP = STEP_CNT_W'(SKIP_W + 3);
  localparam logic [STEP_CNT_W-1:0] STEP_ADVANCE = STEP_CNT_W'(SKIP_W + 4);
  localparam logic [STEP_CNT_W-1:0] STEP_RAISE = STEP_CNT_W'(SKIP_W + 5);
  localparam logic [STEP_CNT_W-1:0] STEP_DONE = STEP_CNT_W'(SKIP_W + 6);

  logic [ STEP_CNT_W-1:0] skip_step_q;
  logic [SKIP_PROD_W-1:0] skip_code_q;
  logic [  PHASE64_W-1:0] skip_carr_q;
  logic [     FRAC_W-1:0] carr_high_q;       // high half of the last term, added a step later
  logic                   carr_carry_q;      // carry out of the low half of the last addition
  logic [       FRAC_W:0] carr_low_sum;
  logic [       FRAC_W:0] phase_low_sum;
  logic [     FRAC_W-1:0] phase_high_sum;
  logic [     FRAC_W-1:0] carr_high_sum;
  logic [SKIP_PROD_W-1:0] code_sum;
  logic                   phase_carry_q;
  logic [SKIP_PROD_W-1:0] code_term_q;
  logic [  PHASE64_W-1:0] carr_term_q;
  logic [     SKIP_W-1:0] blocks_left_q;     // block count bits not yet added
  logic [  SKIP_PROD_W:0] skip_frac_sum;
  logic [    WHOLE_W-1:0] skip_whole_q;      // whole chips of the advance
  logic [SKIP_CHIP_W-1:0] skip_chip_sum;
  logic [SKIP_CHIP_W-1:0] skip_chip_wrap;
  logic [     CHIP_W-1:0] len;
  logic                   skip_wrap_q;
  logic [  PHASE64_W-1:0] skip_phase_q;
  logic [     FRAC_W-1:0] skip_frac_q;
  logic [     CHIP_W-1:0] skip_chip_q;
  logic [    EPOCH_W-1:0] skip_epoch_q;
  logic [            2:0] rate_gap_above_q;  // bit k: target minus epoch count above k
  logic [            2:0] mode_gap_above_q;
  logic [            1:0] skip_raise;
  logic [            1:0] skip_back;         // last epoch raised minus the epoch count before
  logic [         MS_W:0] skip_ms;
  logic                   skip_active;
  logic                   multiply;

  assign len = code_len(band);
  assign skip_active = op_q == OP_SKIP;
  assign multiply = skip_active && (skip_step_q != STEP_LOAD) && (skip_step_q < STEP_FRAC);
  assign carr_low_sum = (FRAC_W + 1)'(add_select(
      SUM_W'(skip_carr_q[FRAC_W-1:0]),
      SUM_W'(blocks_left_q[0] ? carr_term_q[FRAC_W-1:0] : '0),
      1'b0
  ));
  assign carr_high_sum = FRAC_W'(add_select(
      SUM_W'(skip_carr_q[PHASE64_W-1:FRAC_W]), SUM_W'(carr_high_q), carr_carry_q
  ));
  assign code_sum = SKIP_PROD_W'(add_select(
      SUM_W'(skip_code_q), SUM_W'(blocks_left_q[0] ? code_term_q : '0), 1'b0
  ));
  assign phase_low_sum = (FRAC_W + 1)'(add_select(
      SUM_W'(nco_i.carr_phase[FRAC_W-1:0]), SUM_W'(skip_carr_q[FRAC_W-1:0]), 1'b0
  ));
  assign phase_high_sum = FRAC_W'(add_select(
      SUM_W'(nco_i.carr_phase[PHASE64_W-1:FRAC_W]),
      SUM_W'(skip_carr_q[PHASE64_W-1:FRAC_W]),
      phase_carry_q
  ));
  assign skip_frac_sum = (SKIP_PROD_W + 1)'(add_select(
      SUM_W'(nco_i.code_frac), SUM_W'(skip_code_q), 1'b0
  ));
  assign skip_chip_sum = SKIP_CHIP_W'(nco_i.chip) + SKIP_CHIP_W'(skip_whole_q);
  assign skip_chip_wrap = skip_chip_sum - SKIP_CHIP_W'(len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_step_q <= '0;
      skip_code_q <= '0;
      skip_carr_q <= '0;
      code_term_q <= '0;
      carr_term_q <= '0;
      carr_high_q <= '0;
      carr_carry_q <= 1'b0;
      phase_carry_q <= 1'b0;
      blocks_left_q <= '0;
      skip_whole_q <= '0;
      skip_wrap_q <= 1'b0;
      skip_phase_q <= '0;
      skip_frac_q <= '0;
      skip_chip_q <= '0;
      skip_epoch_q <= '0;
      rate_gap_above_q <= '0;
      mode_gap_above_q <= '0;
    end else begin
      if (at_decide_i) begin
        skip_step_q <= '0;
        skip_code_q <= '0;
        skip_carr_q <= '0;
        carr_high_q <= '0;
        carr_carry_q <= 1'b0;
      end else if (skip_active && (skip_step_q != STEP_DONE)) begin
        skip_step_q <= skip_step_q + 1'b1;
      end
      if (skip_active && (skip_step_q == STEP_LOAD)) begin
        code_term_q <= SKIP_PROD_W'(nco_i.code_rate) << 6;
        carr_term_q <= PHASE64_W'($signed(nco_i.carr_rate)) << 6;
        blocks_left_q <= skip_blocks_q;
      end
      if (multiply) begin
        skip_code_q <= code_sum;
        skip_carr_q[FRAC_W-1:0] <= carr_low_sum[FRAC_W-1:0];
        skip_carr_q[PHASE64_W-1:FRAC_W] <= carr_high_sum;
        carr_high_q <= blocks_left_q[0] ? carr_term_q[PHASE64_W-1:FRAC_W] : '0;
        carr_carry_q <= carr_low_sum[FRAC_W];
        code_term_q <= code_term_q << 1;
        carr_term_q <= carr_term_q << 1;
        blocks_left_q <= blocks_left_q >> 1;
      end
      if (skip_active && (skip_step_q == STEP_FRAC)) begin
        skip_frac_q <= skip_frac_sum[FRAC_W-1:0];
        skip_whole_q <= skip_frac_sum[SKIP_PROD_W:FRAC_W];
        skip_phase_q[FRAC_W-1:0] <= phase_low_sum[FRAC_W-1:0];
        phase_carry_q <= phase_low_sum[FRAC_W];
        for (int k = 0; k < 3; k++) begin
          rate_gap_above_q[k] <= $signed(rate_target_less_i[k] - nco_i.epoch) > 0;
          mode_gap_above_q[k] <= $signed(mode_target_less_i[k] - nco_i.epoch) > 0;
        end
      end
      if (skip_active && (skip_step_q == STEP_CHIP)) begin
        // At most one code epoch is crossed
        skip_wrap_q <= !skip_chip_wrap[SKIP_CHIP_W-1];
        skip_chip_q <= !skip_chip_wrap[SKIP_CHIP_W-1] ? skip_chip_wrap[CHIP_W-1:0]
                                                      : skip_chip_sum[CHIP_W-1:0];
        skip_epoch_q <= !skip_chip_wrap[SKIP_CHIP_W-1] ? add_small(nco_i.epoch, 4'sd1) : nco_i.epoch;
        skip_phase_q[PHASE64_W-1:FRAC_W] <= phase_high_sum;
      end
    end
  end

  // The last epoch raised after the advance is the epoch count, plus behind when nothing was
  // raised. Against the count before the advance it is up by skip_back.
  assign skip_raise = skip_wrap_q ? (nco_i.behind ? 2'd0 : 2'd1 + 2'(nco_i.ahead))
                                  : 2'(nco_i.ahead);
  assign skip_ms = (MS_W + 1)'(nco_i.ms_in_bit) + (MS_W + 1)'(skip_raise);
  assign skip_back = 2'(skip_wrap_q) + 2'((skip_raise == '0) && nco_i.behind);

  always_comb begin
    skip_state_o  = nco_i;
    skip_events_o = events_i;
    if (skip_active && (skip_step_q == STEP_ADVANCE)) begin
      skip_state_o.carr_phase = skip_phase_q;
      skip_state_o.code_frac = skip_frac_q;
      skip_state_o.chip = skip_chip_q;
      skip_state_o.epoch = skip_epoch_q;
    end else if (skip_active && (skip_step_q == STEP_RAISE)) begin
      skip_state_o.ms_in_bit = (skip_ms >= (MS_W + 1)'(MS_IN_BIT))
                             ? MS_W'(skip_ms - (MS_W + 1)'(MS_IN_BIT)) : MS_W'(skip_ms);
      skip_state_o.behind = (skip_raise == '0) && nco_i.behind && !skip_wrap_q;
      skip_state_o.ahead = 1'b0;
      skip_state_o.started = 1'b0;
      skip_state_o.invalid = 1'b1;
      skip_events_o.skipped = 1'b1;
      if (nco_i.rate_pend && !gap_above(rate_gap_above_q, skip_back)) begin
        skip_state_o.rate_pend = 1'b0;
        skip_state_o.rate_applied = act_i.rate_req;
        skip_events_o.rate_late = 1'b1;
      end
      if (nco_i.mode_pend && !gap_above(mode_gap_above_q, skip_back)) begin
        skip_state_o.mode_pend = 1'b0;
        skip_state_o.mode_applied = act_i.mode_req;
        skip_events_o.mode_late = 1'b1;
      end
    end
  end

  assign skip_apply_o = skip_active
                     && ((skip_step_q == STEP_ADVANCE) || (skip_step_q == STEP_RAISE));

  // ASSERTIONS
  `LMK_ASSERT(skip_one_epoch,
              (skip_active && (skip_step_q == STEP_CHIP)) |-> !skip_chip_wrap[SKIP_CHIP_W-1]
                                                         || (skip_chip_sum < SKIP_CHIP_W'(len)),
              clk_i, rst_ni)
  `LMK_ASSERT(skip_back_range, (skip_active && (skip_step_q == STEP_RAISE)) |-> (skip_back < 2'd3),
              clk_i, rst_ni)
  `LMK_COVER(cover_skip, op_q == OP_SKIP, clk_i, rst_ni)

endmodule
