// NCO and counter state of the served slot, two samples a cycle.
module lmk_corr_nco
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_corr_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      prepare_i,        // the active context is new
    input  logic                      load_i,           // take the active context
    input  logic                      swap_i,           // the next context becomes active
    input  logic        [EPOCH_W-1:0] next_rate_target_i,
    input  logic        [EPOCH_W-1:0] next_mode_target_i,
    input  logic        [EPOCH_W-1:0] next_epoch_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_load_t                 act_i,  // slot fields are not used here
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      ahead_i,          // engine-local bits of the slot
    input  logic                      partial_valid_i,
    input  corr_op_e                  op_d_i,
    input  status_code_e              status_d_i,
    input  logic                      start_d_i,
    input  logic                      processing_i,
    input  logic                      skip_apply_i,
    input  corr_nco_t                 skip_state_i,
    input  ctx_event_t                skip_events_i,
    output logic [2:0][EPOCH_W-1:0]   rate_target_less_o,  // target less 0, 1 and 2
    output logic [2:0][EPOCH_W-1:0]   mode_target_less_o,
    output corr_nco_t                 nco_o,
    output logic        [  CYC_W-1:0] pair_cycles_o,    // carrier cycles at the pair's start
    output ctx_event_t                events_o,
    output corr_nco_t   [        1:0] mid_o,
    output corr_lane_t  [        1:0] lane_o
);

  `include "lmk_assert.svh"

  localparam int unsigned NUM_EPOCH_STEP = 4;
  localparam int unsigned NUM_PAIR_EPOCH = 2 * NUM_EPOCH_STEP - 1;

  band_e band;
  assign band = act_i.ctx.param.band;

  corr_nco_t                                          nco_q;
  corr_nco_t                                          nco_d;
  corr_nco_t                                          loaded;
  corr_nco_t                                          started;
  corr_nco_t        [               1:0]              after;
  corr_shadow_t                                       shadow;
  logic                                               rate_late;
  logic                                               mode_late;
  ctx_event_t                                         events_q;
  ctx_event_t                                         events_d;
  logic             [NUM_EPOCH_STEP-1:0][EPOCH_W-1:0] rate_near_target_q;
  logic             [NUM_EPOCH_STEP-1:0][EPOCH_W-1:0] mode_near_target_q;
  logic             [NUM_EPOCH_STEP-1:0]              rate_near;
  logic             [NUM_EPOCH_STEP-1:0]              mode_near;
  logic                                               rate_target1;
  logic                                               mode_target1;
  corr_epoch_step_e [               1:0]              epoch_step;
  logic             [NUM_PAIR_EPOCH-1:0][EPOCH_W-1:0] pair_epoch_near;
  logic             [       EPOCH_W-1:0]              pair_epoch;

  assign shadow.rate_req = act_i.rate_req;
  assign shadow.mode_req = act_i.mode_req;
  assign shadow.rate_a = act_i.ctx.rate_a;
  assign shadow.rate_b = act_i.ctx.rate_b;
  assign shadow.mode = act_i.ctx.mode;

  // LOADED STATE
  always_comb begin
    loaded = '0;
    loaded.carr_phase = {act_i.ctx.carr.cycles, act_i.ctx.carr.frac};
    loaded.carr_rate = act_i.ctx.rates.carr_rate;
    loaded.epoch = act_i.ctx.code.epoch;
    loaded.chip = act_i.ctx.ctrl.chip;
    loaded.code_frac = act_i.ctx.code.frac;
    loaded.code_rate = act_i.ctx.rates.code_rate;
    loaded.behind = act_i.ctx.ctrl.behind;
    loaded.ahead = ahead_i;
    loaded.wpos = WPOS_W'(CODE_WIN_BACK);
    loaded.ms_in_bit = act_i.ctx.ctrl.ms_in_bit;
    loaded.dump_cnt = act_i.ctx.ctrl.dump_cnt;
    loaded.part_cnt = act_i.ctx.ctrl.part_cnt;
    loaded.started = act_i.ctx.ctrl.started;
    loaded.first = act_i.ctx.ctrl.first;
    loaded.invalid = act_i.ctx.ctrl.invalid;
    loaded.partial_valid = partial_valid_i;
    loaded.int_len = act_i.ctx.ctrl.int_len;
    loaded.spacing = act_i.ctx.ctrl.spacing;
    loaded.partial = act_i.ctx.ctrl.partial;
    loaded.wipe = act_i.ctx.ctrl.wipe;
    loaded.profile = act_i.ctx.ctrl.profile;
    loaded.rate_applied = act_i.ctx.ctrl.rate_applied;
    loaded.mode_applied = act_i.ctx.ctrl.mode_applied;

    // Start clears the integration and both applied numbers
    started = loaded;
    if (start_d_i) begin
      started.behind = 1'b0;
      started.ahead = 1'b0;
      started.started = 1'b0;
      started.invalid = 1'b0;
      started.first = 1'b1;
      started.partial_valid = 1'b0;
      started.rate_applied = 1'b0;
      started.mode_applied = 1'b0;
    end
    started.rate_pend = act_i.rate_req != started.rate_applied;
    started.mode_pend = act_i.mode_req != started.mode_applied;
  end

  // LATE RULE AT BLOCK START
  // The target is compared with the epoch count plus behind minus ahead. The three outcomes for
  // that correction are registered with the context swap.
  logic [2:0] rate_gap_above_q;  // bit d: target above the epoch count plus d - 1
  logic [2:0] mode_gap_above_q;
  logic [1:0] late_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_gap_above_q <= '0;
      mode_gap_above_q <= '0;
    end else if (swap_i) begin
      for (int d = 0; d < 3; d++) begin
        rate_gap_above_q[d] <= $signed(next_rate_target_i - next_epoch_i - EPOCH_W'(d) + 1'b1) > 0;
        mode_gap_above_q[d] <= $signed(next_mode_target_i - next_epoch_i - EPOCH_W'(d) + 1'b1) > 0;
      end
    end
  end

  assign late_index = 2'd1 + 2'(started.behind) - 2'(started.ahead);
  assign rate_late = (op_d_i == OP_PROCESS) && started.rate_pend
                  && !gap_above(rate_gap_above_q, late_index);
  assign mode_late = (op_d_i == OP_PROCESS) && started.mode_pend
                  && !gap_above(mode_gap_above_q, late_index);

  // UPDATE TARGETS NEAR THE EPOCH COUNT
  // The targets less 0 to 3 are registered with the context swap, so each compare is an equality
  // of two registers. Lane 1 picks its match by the epoch step of lane 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_EPOCH_STEP; k++) begin
        rate_near_target_q[k] <= EPOCH_W'(1) - EPOCH_W'(k);
        mode_near_target_q[k] <= EPOCH_W'(1) - EPOCH_W'(k);
      end
    end else if (swap_i) begin
      for (int k = 0; k < NUM_EPOCH_STEP; k++) begin
        rate_near_target_q[k] <= next_rate_target_i - EPOCH_W'(k) + EPOCH_W'(1);
        mode_near_target_q[k] <= next_mode_target_i - EPOCH_W'(k) + EPOCH_W'(1);
      end
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_target_less
    assign rate_target_less_o[k] = rate_near_target_q[k+1];
    assign mode_target_less_o[k] = mode_near_target_q[k+1];
  end

  always_comb begin
    for (int k = 0; k < NUM_EPOCH_STEP; k++) begin
      rate_near[k] = nco_q.epoch == rate_near_target_q[k];
      mode_near[k] = nco_q.epoch == mode_near_target_q[k];
    end
  end

  always_comb begin
    unique case (epoch_step[0])
      EPOCH_DEC: begin
        rate_target1 = rate_near[0];
        mode_target1 = mode_near[0];
      end
      EPOCH_INC: begin
        rate_target1 = rate_near[2];
        mode_target1 = mode_near[2];
      end
      EPOCH_INC2: begin
        rate_target1 = rate_near[3];
        mode_target1 = mode_near[3];
      end
      default: begin
        rate_target1 = rate_near[1];
        mode_target1 = mode_near[1];
      end
    endcase
  end

  // EPOCH COUNT AFTER THE PAIR
  // It is selected from counts formed beside the steps, as the second lane's own increment would
  // start only after the first lane's epoch step.
  always_comb begin
    for (int k = 0; k < NUM_PAIR_EPOCH; k++) begin
      pair_epoch_near[k] = add_small(nco_q.epoch, 4'(k - 2));
    end
    pair_epoch = pair_epoch_near[epoch_step_rank(epoch_step[0])+epoch_step_rank(epoch_step[1])];
  end

  // CARRIER CYCLES
  // The lanes work on the carrier fraction and the change of the cycle count over the pair. The
  // change is registered and added to the cycle count on the next cycle, which also settles it
  // after the last pair.
  logic signed [    2:0] carr_delta_q;
  logic signed [    2:0] carr_delta_d;
  logic        [CYC_W-1:0] pair_cycles;
  corr_nco_t             relative;

  assign pair_cycles = add_small(nco_q.carr_phase[PHASE64_W-1:FRAC_W], 4'(carr_delta_q));
  assign pair_cycles_o = pair_cycles;

  always_comb begin
    relative = nco_q;
    relative.carr_phase = {{CYC_W{1'b0}}, nco_q.carr_phase[FRAC_W-1:0]};
  end

  // CHIPS NEAR THE STATE
  // Lane 1 picks its chip and neighbours by the chip step of lane 0.
  logic            [CHIP_W-1:0] len;
  logic            [CHIP_W-1:0] chip_dec;
  logic            [CHIP_W-1:0] chip_inc;
  logic            [CHIP_W-1:0] chip_inc2;
  corr_chip_t                   chip0;
  corr_chip_t                   chip1;
  corr_chip_t      [       3:0] chip_near;
  /* verilator lint_off UNUSEDSIGNAL */
  corr_chip_step_e [       1:0] chip_step;  // lane 1's own step is not needed
  /* verilator lint_on UNUSEDSIGNAL */

  assign len = code_len(band);
  assign chip_dec = (nco_q.chip == '0) ? len - 1'b1 : nco_q.chip - 1'b1;
  assign chip_inc = (nco_q.chip == len - 1'b1) ? '0 : nco_q.chip + 1'b1;
  assign chip_inc2 = (nco_q.chip == len - 1'b1) ? CHIP_W'(1)
                   : (nco_q.chip == len - CHIP_W'(2)) ? '0 : nco_q.chip + CHIP_W'(2);
  assign chip_near[CHIP_SAME] = chip_info(nco_q.chip, len);
  assign chip_near[CHIP_DEC] = chip_info(chip_dec, len);
  assign chip_near[CHIP_INC] = chip_info(chip_inc, len);
  assign chip_near[CHIP_INC2] = chip_info(chip_inc2, len);
  assign chip0 = chip_near[CHIP_SAME];
  assign chip1 = chip_near[chip_step[0]];

  // LANES
  // Both lanes take their neighbouring epoch counts from the counts formed beside the pair, lane 1
  // by the epoch step of lane 0, so no incrementer follows another.
  corr_sums_t sums0;
  corr_sums_t sums1;
  corr_near_t near0;
  corr_near_t near1;
  logic [2:0] rank0;

  assign rank0 = epoch_step_rank(epoch_step[0]);
  assign near0.dec = pair_epoch_near[1];
  assign near0.inc = pair_epoch_near[3];
  assign near0.inc2 = pair_epoch_near[4];
  // Ranks run from 0 to 3, so every read below stays inside the seven counts.
  always_comb begin
    near1 = '0;
    unique case (rank0)
      3'd0: begin
        near1.dec = pair_epoch_near[0];
        near1.inc = pair_epoch_near[2];
        near1.inc2 = pair_epoch_near[3];
      end
      3'd1: begin
        near1.dec = pair_epoch_near[1];
        near1.inc = pair_epoch_near[3];
        near1.inc2 = pair_epoch_near[4];
      end
      3'd2: begin
        near1.dec = pair_epoch_near[2];
        near1.inc = pair_epoch_near[4];
        near1.inc2 = pair_epoch_near[5];
      end
      3'd3: begin
        near1.dec = pair_epoch_near[3];
        near1.inc = pair_epoch_near[5];
        near1.inc2 = pair_epoch_near[6];
      end
      default: ;
    endcase
  end

  // CODE SUMS
  // The code sums of a pair are registered on the cycle before it. During a block they are formed
  // for each outcome of the running pair (no update, an update on lane 0 or on lane 1) and the
  // outcome selects, so the carries into the chip leave a register. Each sum is the fraction at
  // the running pair's start plus a constant of the block, which is formed from the active
  // context over cycles 0 and 1.
  // The round time reaches every engine across the die, so none of these wide registers waits on
  // it. The partial sums are formed in every cycle, because the active context holds from the
  // swap to the next, and the constants load on a copy of prepare_i, as load_i always follows
  // prepare_i by one cycle (asserted below).
  localparam int unsigned CODE_STEP_SHIFT = 17;

  logic        [    FRAC_W-1:0] step_low;   // modulo one chip, the sign is taken apart
  logic        [CODE_SUM_W-1:0] rate;
  logic        [CODE_SUM_W-1:0] rate_new;
  logic        [CODE_SUM_W-1:0] step;
  logic        [CODE_SUM_W-1:0] rate3_q;
  logic        [CODE_SUM_W-1:0] rate_new3_q;
  logic        [CODE_SUM_W-1:0] s_rn_q;
  logic        [CODE_SUM_W-1:0] s_2rn_q;
  logic        [CODE_SUM_W-1:0] r_s_q;
  logic        [CODE_SUM_W-1:0] r2_s_q;
  corr_const_t                  const_now_q;     // the block's first pair
  corr_const_t                  const_before_q;  // the next pair, no update applied yet
  corr_const_t                  const_after_q;   // the next pair, after an update
  corr_const_t                  const_hit0_q;    // the next pair, after an update on lane 0
  corr_const_t                  const_hit1_q;    // the next pair, after an update on lane 1
  corr_const_t                  const_next;
  logic                         rate_done_q;     // the rate update was applied in this block
  logic                         prepare_q;       // load_i in this cycle
  corr_code_t  [           1:0] code_now;
  corr_code_t  [           1:0] code_next;
  corr_code_t  [           1:0] code_hit0;
  corr_code_t  [           1:0] code_hit1;
  corr_code_t  [           1:0] code_q;
  corr_carr_t                   carr0;
  corr_carr_t                   carr1;

  assign step_low = FRAC_W'(shadow.rate_b.code_step) << CODE_STEP_SHIFT;
  assign rate = CODE_SUM_W'(act_i.ctx.rates.code_rate);
  assign rate_new = CODE_SUM_W'(shadow.rate_a.code_rate);
  assign step = CODE_SUM_W'(step_low);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate3_q <= '0;
      rate_new3_q <= '0;
      s_rn_q <= '0;
      s_2rn_q <= '0;
      r_s_q <= '0;
      r2_s_q <= '0;
      const_now_q <= '0;
      const_before_q <= '0;
      const_after_q <= '0;
      const_hit0_q <= '0;
      const_hit1_q <= '0;
      rate_done_q <= 1'b0;
      prepare_q <= 1'b0;
      code_q <= '0;
    end else begin
      prepare_q <= prepare_i;
      rate3_q <= rate + (rate << 1);
      rate_new3_q <= rate_new + (rate_new << 1);
      s_rn_q <= step + rate_new;
      s_2rn_q <= step + (rate_new << 1);
      r_s_q <= rate + step;
      r2_s_q <= (rate << 1) + step;
      if (prepare_q) begin
        const_now_q <= '{
            start: '0,
            r: rate,
            r2: rate << 1,
            s: step,
            s_rn: s_rn_q,
            s_2rn: s_2rn_q,
            r_s: r_s_q,
            r_s_rn: r_s_q + rate_new
        };
        const_before_q <= '{
            start: rate << 1,
            r: rate3_q,
            r2: rate << 2,
            s: r2_s_q,
            s_rn: r2_s_q + rate_new,
            s_2rn: r2_s_q + (rate_new << 1),
            r_s: rate3_q + step,
            r_s_rn: rate3_q + s_rn_q
        };
        const_after_q <= '{start: rate_new << 1, r: rate_new3_q, r2: rate_new << 2, default: '0};
        const_hit0_q <= '{
            start: s_2rn_q,
            r: step + rate_new3_q,
            r2: step + (rate_new << 2),
            default: '0
        };
        const_hit1_q <= '{
            start: r_s_q + rate_new,
            r: r_s_q + (rate_new << 1),
            r2: r_s_q + rate_new3_q,
            default: '0
        };
      end
      if (load_i) begin
        rate_done_q <= 1'b0;
      end else if (processing_i && (lane_o[0].rate_hit || lane_o[1].rate_hit)) begin
        rate_done_q <= 1'b1;
      end
      if (!processing_i) begin
        code_q <= code_now;
      end else if (lane_o[0].rate_hit) begin
        code_q <= code_hit0;
      end else if (lane_o[1].rate_hit) begin
        code_q <= code_hit1;
      end else begin
        code_q <= code_next;
      end
    end
  end

  assign const_next = rate_done_q ? const_after_q : const_before_q;

  lmk_corr_code u_code_now (
      .frac_i (nco_q.code_frac),
      .const_i(const_now_q),
      .code_o (code_now)
  );

  lmk_corr_code u_code_next (
      .frac_i (nco_q.code_frac),
      .const_i(const_next),
      .code_o (code_next)
  );

  lmk_corr_code #(
      .UPDATE(1'b0)
  ) u_code_hit0 (
      .frac_i (nco_q.code_frac),
      .const_i(const_hit0_q),
      .code_o (code_hit0)
  );

  lmk_corr_code #(
      .UPDATE(1'b0)
  ) u_code_hit1 (
      .frac_i (nco_q.code_frac),
      .const_i(const_hit1_q),
      .code_o (code_hit1)
  );

  // CARRIER SUMS
  lmk_corr_carr u_carr (
      .nco_i   (nco_q),
      .shadow_i(shadow),
      .hit0_i  (lane_o[0].rate_hit),
      .carr0_o (carr0),
      .carr1_o (carr1)
  );

  always_comb begin
    sums0.step_sum = code_q[0].step_sum;
    sums0.hit_sum = code_q[0].hit_sum;
    sums0.miss_sum = code_q[0].miss_sum;
    sums0.carr = carr0;
    sums1.step_sum = code_q[1].step_sum;
    sums1.hit_sum = code_q[1].hit_sum;
    sums1.miss_sum = lane_o[0].rate_hit ? code_q[1].miss_sum_hit0 : code_q[1].miss_sum;
    sums1.carr = carr1;
  end

  lmk_corr_step u_step0 (
      .state_i      (relative),
      .shadow_i     (shadow),
      .band_i       (band),
      .active_i     (processing_i),
      .rate_target_i(rate_near[1]),
      .mode_target_i(mode_near[1]),
      .sums_i       (sums0),
      .epoch_near_i (near0),
      .chip_i       (chip0),
      .mid_o        (mid_o[0]),
      .state_o      (after[0]),
      .epoch_step_o (epoch_step[0]),
      .chip_step_o  (chip_step[0]),
      .lane_o       (lane_o[0])
  );

  lmk_corr_step u_step1 (
      .state_i      (after[0]),
      .shadow_i     (shadow),
      .band_i       (band),
      .active_i     (processing_i),
      .rate_target_i(rate_target1),
      .mode_target_i(mode_target1),
      .sums_i       (sums1),
      .epoch_near_i (near1),
      .chip_i       (chip1),
      .mid_o        (mid_o[1]),
      .state_o      (after[1]),
      .epoch_step_o (epoch_step[1]),
      .chip_step_o  (chip_step[1]),
      .lane_o       (lane_o[1])
  );

  // NEXT STATE
  always_comb begin
    nco_d = nco_q;
    nco_d.carr_phase[PHASE64_W-1:FRAC_W] = pair_cycles;
    carr_delta_d = '0;
    events_d = events_q;
    if (load_i) begin
      nco_d = started;
      events_d = '0;
      events_d.started = start_d_i;
      if (rate_late) begin
        nco_d.rate_pend = 1'b0;
        nco_d.rate_applied = act_i.rate_req;
        events_d.rate_late = 1'b1;
      end
      if (mode_late) begin
        nco_d.mode_pend = 1'b0;
        nco_d.mode_applied = act_i.mode_req;
        events_d.mode_late = 1'b1;
      end
      unique case (status_d_i)
        STATUS_DISABLED: events_d.stopped = 1'b1;
        STATUS_START_MISSED: begin
          events_d.stopped = 1'b1;
          events_d.start_missed = 1'b1;
        end
        STATUS_RESYNC_LOST: events_d.resync_lost = 1'b1;
        default: ;
      endcase
    end else if (processing_i) begin
      nco_d = after[1];
      nco_d.epoch = pair_epoch;
      nco_d.carr_phase[PHASE64_W-1:FRAC_W] = pair_cycles;
      carr_delta_d = after[1].carr_phase[FRAC_W+2:FRAC_W];
      events_d.rate_applied = events_q.rate_applied || lane_o[0].rate_hit || lane_o[1].rate_hit;
      events_d.mode_applied = events_q.mode_applied || lane_o[0].mode_hit || lane_o[1].mode_hit;
    end else if (skip_apply_i) begin
      nco_d = skip_state_i;
      events_d = skip_events_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_q <= '0;
      events_q <= '0;
      carr_delta_q <= '0;
    end else begin
      nco_q <= nco_d;
      events_q <= events_d;
      carr_delta_q <= carr_delta_d;
    end
  end

  assign nco_o = nco_q;
  assign events_o = events_q;

  // ASSERTIONS
  `LMK_ASSERT(one_epoch_per_pair, processing_i |-> !(lane_o[0].epoch && lane_o[1].epoch), clk_i,
              rst_ni)
  `LMK_ASSERT(
      epoch_once,
      processing_i |-> !(after[1].ahead && (lane_o[1].epoch || lane_o[0].epoch) && !lane_o[1].epoch),
      clk_i, rst_ni)
  `LMK_ASSERT(window_span,
              processing_i |-> (nco_q.wpos < WPOS_W'(CODE_WIN - 1)) && (nco_q.wpos != '0), clk_i,
              rst_ni)
  `LMK_ASSERT(step_no_double_behind,
              processing_i |-> !(mid_o[0].behind && nco_q.behind && lane_o[0].rate_hit), clk_i,
              rst_ni)
  `LMK_ASSERT(epoch_step_lane0, after[0].epoch == epoch_stepped(nco_q.epoch, epoch_step[0]), clk_i,
              rst_ni)
  `LMK_ASSERT(epoch_step_lane1, after[1].epoch == epoch_stepped(after[0].epoch, epoch_step[1]),
              clk_i, rst_ni)
  `LMK_ASSERT(pair_epoch_match, pair_epoch == after[1].epoch, clk_i, rst_ni)
  `LMK_ASSERT(epoch_near_sums,
              (pair_epoch_near[0] == nco_q.epoch - EPOCH_W'(2))
              && (pair_epoch_near[1] == nco_q.epoch - EPOCH_W'(1))
              && (pair_epoch_near[6] == nco_q.epoch + EPOCH_W'(4)), clk_i, rst_ni)
  `LMK_ASSERT(lane1_rate_target, rate_target1 == (after[0].epoch == act_i.ctx.rate_b.target),
              clk_i, rst_ni)
  `LMK_ASSERT(lane1_mode_target, mode_target1 == (after[0].epoch == act_i.ctx.mode.target), clk_i,
              rst_ni)
  `LMK_ASSERT(chip_near_lane1, chip1 == chip_info(after[0].chip, len), clk_i, rst_ni)
  `LMK_ASSERT(late_index_range, load_i |-> (late_index < 2'd3), clk_i, rst_ni)
  `LMK_ASSERT(load_after_prepare, load_i == prepare_q, clk_i, rst_ni)
  `LMK_ASSERT(carr_delta_range,
              processing_i |-> ($signed(after[1].carr_phase[PHASE64_W-1:FRAC_W]) >= -3)
                               && ($signed(after[1].carr_phase[PHASE64_W-1:FRAC_W]) <= 3),
              clk_i, rst_ni)
  `LMK_ASSERT(carr_settled, (load_i || skip_apply_i) |-> (carr_delta_q == '0), clk_i, rst_ni)
  `LMK_COVER(cover_epoch_lane1, processing_i && lane_o[1].epoch, clk_i, rst_ni)

endmodule
