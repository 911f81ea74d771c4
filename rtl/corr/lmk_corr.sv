// Time-multiplexed correlator engine serving one slot per phase.
module lmk_corr
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_corr_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  sched_time_t                time_i,
    input  ring_bus_t   [NUM_RING-1:0] bus_i,
    input  logic        [  TIME_W-1:0] sample_count_i,
    input  ctx_load_t                  load_i,
    output ctx_store_t                 store_o,
    output cgen_req_t                  cgen_req_o,
    input  logic                       cgen_gnt_i,
    input  cgen_rsp_t                  cgen_rsp_i,
    input  tic_t                       tic_i,
    output dump_t                      dump_o,
    input  logic                       dump_ready_i,
    output latch_t                     latch_o,
    input  logic                       latch_ready_i
);

  `include "lmk_assert.svh"

  localparam int unsigned RING_W = $clog2(NUM_RING);
  localparam int unsigned SKIP_PROD_W = FRAC_W + SKIP_W + 6;
  localparam logic [BLOCK_W-1:0] SKIP_MAX = BLOCK_W'(64);
  localparam int unsigned COUNT_HI_W = TIME_W - BLOCK_W;
  localparam int unsigned NUM_EPOCH_STEP = 4;
  localparam int unsigned NUM_PAIR_EPOCH = 2 * NUM_EPOCH_STEP - 1;

  // ROUND TIME
  logic [PHASE_W+CYCLE_W-1:0] time_q;
  logic                       time_new;
  logic                       at_start;
  logic                       at_decide;
  logic                       at_store;
  logic                       at_dump;
  logic                       at_swap;

  assign time_new = time_i.running
                 && (time_i.round_start || ({time_i.phase, time_i.cycle} != time_q));
  assign at_start = time_new && (time_i.cycle == CYCLE_W'(0));
  assign at_decide = time_new && (time_i.cycle == CYCLE_W'(1));
  assign at_store = time_new && (time_i.cycle == CYCLE_W'(STORE_CYCLE - 1));
  assign at_dump = time_new && (time_i.cycle == CYCLE_W'(STORE_CYCLE));
  assign at_swap = time_new && (time_i.cycle == CYCLE_W'(SWAP_CYCLE));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= {time_i.phase, time_i.cycle};
    end
  end

  // NEXT CONTEXT AND CODE WINDOW
  ctx_load_t                next_q;
  logic                     next_win_valid_q;
  logic      [CODE_WIN-1:0] next_win_q;
  cgen_req_t                cgen_req_q;
  logic      [  CHIP_W-1:0] load_len;
  logic      [    CHIP_W:0] load_back;
  logic                     load_serves;

  assign load_len = code_len(load_i.ctx.param.band);
  assign load_back = {1'b0, load_i.ctx.ctrl.chip} - (CHIP_W + 1)'(CODE_WIN_BACK);
  assign load_serves = ((load_i.state == SLOT_ARMED) || (load_i.state == SLOT_RUNNING))
                    && !load_i.disable_req && !load_i.fault_report;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      next_win_valid_q <= 1'b0;
      next_win_q <= '0;
      cgen_req_q <= '0;
    end else begin
      if (load_i.valid) begin
        next_q <= load_i;
        next_win_valid_q <= 1'b0;
        cgen_req_q.valid <= load_serves;
        cgen_req_q.band <= load_i.ctx.param.band;
        cgen_req_q.prn <= load_i.ctx.param.prn;
        cgen_req_q.chip <= load_back[CHIP_W] ? load_back[CHIP_W-1:0] + load_len
                                             : load_back[CHIP_W-1:0];
      end else if (at_swap) begin
        next_q.valid <= 1'b0;
      end else if (cgen_gnt_i) begin
        cgen_req_q.valid <= 1'b0;
      end
      if (cgen_rsp_i.valid) begin
        next_win_valid_q <= 1'b1;
        next_win_q <= cgen_rsp_i.chips;
      end
    end
  end

  assign cgen_req_o = cgen_req_q;

  // ACTIVE CONTEXT
  ctx_load_t                   act_q;
  logic         [CODE_WIN-1:0] act_win_q;
  logic                        act_win_valid_q;
  logic         [ PHASE_W-1:0] set_q;
  logic         [  RING_W-1:0] ring;
  band_e                       band;
  corr_shadow_t                shadow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= '0;
      act_win_q <= '0;
      act_win_valid_q <= 1'b0;
      set_q <= '0;
    end else if (at_swap) begin
      act_q <= next_q;
      act_win_q <= next_win_q;
      act_win_valid_q <= next_win_valid_q;
      set_q <= time_i.phase + 1'b1;
    end
  end

  assign ring = {act_q.ctx.param.antenna, act_q.ctx.param.band};
  assign band = act_q.ctx.param.band;
  assign shadow.rate_req = act_q.rate_req;
  assign shadow.mode_req = act_q.mode_req;
  assign shadow.rate_a = act_q.ctx.rate_a;
  assign shadow.rate_b = act_q.ctx.rate_b;
  assign shadow.mode = act_q.ctx.mode;

  // BLOCK DECISION
  logic         [  BLOCK_W-1:0] bus_block;
  logic         [  BLOCK_W-1:0] block_diff;
  logic                         is_running;
  logic                         is_armed;
  corr_op_e                     op_d;
  corr_op_e                     op_q;
  status_code_e                 status_d;
  status_code_e                 status_q;
  logic                         start_d;
  logic         [  BLOCK_W-1:0] block_q;
  logic         [   SKIP_W-1:0] skip_blocks_q;
  logic         [   TIME_W-1:0] band_count_q;
  logic         [NUM_PHASE-1:0] ahead_q;
  logic         [NUM_PHASE-1:0] partial_valid_q;

  assign bus_block = bus_i[ring].block;
  assign is_running = act_q.valid && (act_q.state == SLOT_RUNNING);
  assign is_armed = act_q.valid && (act_q.state == SLOT_ARMED);
  assign block_diff = bus_block - (is_armed ? act_q.ctx.param.start_block
                                            : act_q.ctx.ctrl.next_block);

  always_comb begin
    op_d = OP_NONE;
    status_d = STATUS_NONE;
    start_d = 1'b0;
    if (act_q.valid && act_q.fault_report) begin
      op_d = OP_STATUS;
      status_d = STATUS_FAULT;
    end else if ((is_running || is_armed) && act_q.disable_req) begin
      op_d = OP_STATUS;
      status_d = STATUS_DISABLED;
    end else if (is_running || is_armed) begin
      if (block_diff[BLOCK_W-1]) begin
        op_d = OP_WAIT;
      end else if (block_diff == '0) begin
        op_d = OP_PROCESS;
        start_d = is_armed;
      end else if (is_armed) begin
        op_d = OP_STATUS;
        status_d = STATUS_START_MISSED;
      end else if (block_diff <= SKIP_MAX) begin
        op_d = OP_SKIP;
      end else begin
        op_d = OP_STATUS;
        status_d = STATUS_RESYNC_LOST;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= OP_NONE;
      status_q <= STATUS_NONE;
      block_q <= '0;
      skip_blocks_q <= '0;
      band_count_q <= '0;
    end else if (at_start) begin
      op_q <= op_d;
      status_q <= status_d;
      block_q <= bus_block;
      skip_blocks_q <= SKIP_W'(block_diff) + 1'b1;
      band_count_q <= (band == BAND_GLO) ? (sample_count_i >> 7) : (sample_count_i >> 8);
    end
  end

  // BLOCK TIME AND TIC
  // The full block index is the latest count whose low half is the bus block: the high half,
  // less one when the bus block is above the low half. It is built without a full-width subtract
  // so that the TIC compare has time after the late TIC input.
  logic [    COUNT_HI_W-1:0] count_hi;
  logic [    COUNT_HI_W-1:0] count_hi_dec;
  logic                      block_borrow;
  logic [        TIME_W-1:0] full_block;
  logic [        TIME_W-1:0] tic_block;
  logic [        TIME_W-1:0] base_time_q;
  logic                      tic_hit_q;
  logic [SAMPLE_INDEX_W-1:0] tic_index_q;
  logic [              15:0] tic_number_q;

  assign count_hi = band_count_q[TIME_W-1:BLOCK_W];
  assign count_hi_dec = count_hi - 1'b1;
  assign block_borrow = band_count_q[BLOCK_W-1:0] < block_q;
  assign full_block = {block_borrow ? count_hi_dec : count_hi, block_q};
  assign tic_block = (band == BAND_GLO) ? (tic_i.sample >> 7) : (tic_i.sample >> 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_time_q <= '0;
      tic_hit_q <= 1'b0;
      tic_index_q <= '0;
      tic_number_q <= '0;
    end else if (at_decide) begin
      base_time_q <= (band == BAND_GLO) ? (full_block << 7) : (full_block << 8);
      tic_hit_q <= tic_i.active && (tic_block == full_block);
      tic_index_q <= (band == BAND_GLO) ? tic_i.sample[6:1] : tic_i.sample[7:2];
      tic_number_q <= tic_i.number;
    end
  end

  // SAMPLE PAIRS
  logic [       1:0] pair_valid_q;
  iq_t  [       1:0] pair0_q;
  iq_t  [       1:0] pair1_q;
  logic [PAIR_W-1:0] pair_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= '0;
      pair0_q <= '0;
      pair1_q <= '0;
      pair_index_q <= '0;
    end else begin
      pair_valid_q[0] <= time_new && (time_i.cycle < CYCLE_W'(PAIRS_PER_BLOCK));
      pair0_q <= bus_i[ring].sample;
      pair_valid_q[1] <= pair_valid_q[0];
      pair1_q <= pair0_q;
      if (pair_valid_q[1]) begin
        pair_index_q <= pair_index_q + 1'b1;
      end else if (at_start) begin
        pair_index_q <= '0;
      end
    end
  end

  // NCO STATE
  corr_nco_t                                          nco_q;
  corr_nco_t                                          nco_d;
  corr_nco_t                                          loaded;
  corr_nco_t                                          started;
  corr_nco_t        [               1:0]              mid;
  corr_nco_t        [               1:0]              after;
  corr_lane_t       [               1:0]              lane;
  logic                                               processing;
  logic             [       EPOCH_W-1:0]              last_raised;
  logic                                               rate_late;
  logic                                               mode_late;
  ctx_event_t                                         events_q;
  ctx_event_t                                         events_d;
  logic             [NUM_EPOCH_STEP-1:0]              rate_near;
  logic             [NUM_EPOCH_STEP-1:0]              mode_near;
  logic                                               rate_target1;
  logic                                               mode_target1;
  corr_epoch_step_e [               1:0]              epoch_step;
  logic             [NUM_PAIR_EPOCH-1:0][EPOCH_W-1:0] pair_epoch_near;
  logic             [       EPOCH_W-1:0]              pair_epoch;

  assign processing = (op_q == OP_PROCESS) && pair_valid_q[1];

  always_comb begin
    loaded = '0;
    loaded.carr_phase = {act_q.ctx.carr.cycles, act_q.ctx.carr.frac};
    loaded.carr_rate = act_q.ctx.rates.carr_rate;
    loaded.epoch = act_q.ctx.code.epoch;
    loaded.chip = act_q.ctx.ctrl.chip;
    loaded.code_frac = act_q.ctx.code.frac;
    loaded.code_rate = act_q.ctx.rates.code_rate;
    loaded.behind = act_q.ctx.ctrl.behind;
    loaded.ahead = ahead_q[set_q];
    loaded.wpos = WPOS_W'(CODE_WIN_BACK);
    loaded.ms_in_bit = act_q.ctx.ctrl.ms_in_bit;
    loaded.dump_cnt = act_q.ctx.ctrl.dump_cnt;
    loaded.part_cnt = act_q.ctx.ctrl.part_cnt;
    loaded.started = act_q.ctx.ctrl.started;
    loaded.first = act_q.ctx.ctrl.first;
    loaded.invalid = act_q.ctx.ctrl.invalid;
    loaded.partial_valid = partial_valid_q[set_q];
    loaded.int_len = act_q.ctx.ctrl.int_len;
    loaded.spacing = act_q.ctx.ctrl.spacing;
    loaded.partial = act_q.ctx.ctrl.partial;
    loaded.wipe = act_q.ctx.ctrl.wipe;
    loaded.profile = act_q.ctx.ctrl.profile;
    loaded.rate_applied = act_q.ctx.ctrl.rate_applied;
    loaded.mode_applied = act_q.ctx.ctrl.mode_applied;

    // Start clears the integration and both applied numbers
    started = loaded;
    if (start_d) begin
      started.behind = 1'b0;
      started.ahead = 1'b0;
      started.started = 1'b0;
      started.invalid = 1'b0;
      started.first = 1'b1;
      started.partial_valid = 1'b0;
      started.rate_applied = 1'b0;
      started.mode_applied = 1'b0;
    end
    started.rate_pend = act_q.rate_req != started.rate_applied;
    started.mode_pend = act_q.mode_req != started.mode_applied;
  end

  // Late rule at block start, against the epoch count plus behind minus ahead
  assign last_raised = started.epoch + EPOCH_W'(started.behind) - EPOCH_W'(started.ahead);
  assign rate_late = (op_d == OP_PROCESS) && started.rate_pend && !($signed(
      act_q.ctx.rate_b.target - last_raised
  ) > 0);
  assign mode_late = (op_d == OP_PROCESS) && started.mode_pend && !($signed(
      act_q.ctx.mode.target - last_raised
  ) > 0);

  // Update targets near the epoch count
  // Lane 1 picks its target matches by the epoch step of lane 0 instead of comparing the epoch
  // count after lane 0, which would put a full compare behind both lanes' adders.
  always_comb begin
    for (int k = 0; k < NUM_EPOCH_STEP; k++) begin
      rate_near[k] = nco_q.epoch == act_q.ctx.rate_b.target - EPOCH_W'(k) + EPOCH_W'(1);
      mode_near[k] = nco_q.epoch == act_q.ctx.mode.target - EPOCH_W'(k) + EPOCH_W'(1);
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

  // Epoch count after the pair
  // It is selected from counts formed beside the steps, as the second lane's own increment would
  // start only after the first lane's epoch step.
  always_comb begin
    for (int k = 0; k < NUM_PAIR_EPOCH; k++) begin
      pair_epoch_near[k] = nco_q.epoch + EPOCH_W'(k) - EPOCH_W'(2);
    end
    pair_epoch = pair_epoch_near[epoch_step_rank(epoch_step[0])+epoch_step_rank(epoch_step[1])];
  end

  lmk_corr_step u_step0 (
      .state_i      (nco_q),
      .shadow_i     (shadow),
      .band_i       (band),
      .active_i     (processing),
      .rate_target_i(rate_near[1]),
      .mode_target_i(mode_near[1]),
      .mid_o        (mid[0]),
      .state_o      (after[0]),
      .epoch_step_o (epoch_step[0]),
      .lane_o       (lane[0])
  );

  lmk_corr_step u_step1 (
      .state_i      (after[0]),
      .shadow_i     (shadow),
      .band_i       (band),
      .active_i     (processing),
      .rate_target_i(rate_target1),
      .mode_target_i(mode_target1),
      .mid_o        (mid[1]),
      .state_o      (after[1]),
      .epoch_step_o (epoch_step[1]),
      .lane_o       (lane[1])
  );

  // SKIP ADVANCE
  logic [                        1:0] skip_step_q;
  logic                               skip_wrap_q;
  logic [            SKIP_PROD_W-1:0] skip_code_q;
  logic [              PHASE64_W-1:0] skip_carr_q;
  logic [FRAC_W+SKIP_PROD_W-FRAC_W:0] skip_frac_sum;
  logic [     SKIP_PROD_W-FRAC_W+1:0] skip_chip_sum;
  logic [     SKIP_PROD_W-FRAC_W+1:0] skip_chip_wrap;
  logic [                 CHIP_W-1:0] act_len;
  logic [                        1:0] skip_raise;
  logic [                EPOCH_W-1:0] skip_last;
  logic [                     MS_W:0] skip_ms;

  assign act_len = code_len(band);
  assign skip_frac_sum = {{(SKIP_PROD_W - FRAC_W + 1) {1'b0}}, nco_q.code_frac}
                       + {1'b0, skip_code_q};
  assign skip_chip_sum = (SKIP_PROD_W - FRAC_W + 2)'(nco_q.chip)
                       + (SKIP_PROD_W - FRAC_W + 2)'(skip_frac_sum[SKIP_PROD_W:FRAC_W]);
  assign skip_chip_wrap = skip_chip_sum - (SKIP_PROD_W - FRAC_W + 2)'(act_len);
  assign skip_raise = skip_wrap_q ? (nco_q.behind ? 2'd0 : 2'd1 + 2'(nco_q.ahead))
                                  : 2'(nco_q.ahead);
  assign skip_ms = (MS_W + 1)'(nco_q.ms_in_bit) + (MS_W + 1)'(skip_raise);
  assign skip_last = (skip_raise != '0) ? nco_q.epoch : nco_q.epoch + EPOCH_W'(nco_q.behind);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_step_q <= '0;
      skip_code_q <= '0;
      skip_carr_q <= '0;
    end else begin
      if (at_start) begin
        skip_step_q <= '0;
      end else if ((op_q == OP_SKIP) && (skip_step_q != 2'd3)) begin
        skip_step_q <= skip_step_q + 1'b1;
      end
      if ((op_q == OP_SKIP) && (skip_step_q == 2'd0)) begin
        skip_code_q <= SKIP_PROD_W'(nco_q.code_rate * skip_blocks_q) << 6;
        skip_carr_q <= PHASE64_W'($signed(nco_q.carr_rate) * $signed({1'b0, skip_blocks_q})) << 6;
      end
    end
  end

  // NCO NEXT STATE
  always_comb begin
    nco_d = nco_q;
    events_d = events_q;
    if (at_start) begin
      nco_d = started;
      events_d = '0;
      events_d.started = start_d;
      if (rate_late) begin
        nco_d.rate_pend = 1'b0;
        nco_d.rate_applied = act_q.rate_req;
        events_d.rate_late = 1'b1;
      end
      if (mode_late) begin
        nco_d.mode_pend = 1'b0;
        nco_d.mode_applied = act_q.mode_req;
        events_d.mode_late = 1'b1;
      end
      unique case (status_d)
        STATUS_DISABLED: events_d.stopped = 1'b1;
        STATUS_START_MISSED: begin
          events_d.stopped = 1'b1;
          events_d.start_missed = 1'b1;
        end
        STATUS_RESYNC_LOST: events_d.resync_lost = 1'b1;
        default: ;
      endcase
    end else if (processing) begin
      nco_d = after[1];
      nco_d.epoch = pair_epoch;
      events_d.rate_applied = events_q.rate_applied || lane[0].rate_hit || lane[1].rate_hit;
      events_d.mode_applied = events_q.mode_applied || lane[0].mode_hit || lane[1].mode_hit;
    end else if ((op_q == OP_SKIP) && (skip_step_q == 2'd1)) begin
      // Advance over the missed blocks and the bus block, at most one code epoch
      nco_d.carr_phase = nco_q.carr_phase + skip_carr_q;
      nco_d.code_frac  = skip_frac_sum[FRAC_W-1:0];
      if (!skip_chip_wrap[SKIP_PROD_W-FRAC_W+1]) begin
        nco_d.chip  = skip_chip_wrap[CHIP_W-1:0];
        nco_d.epoch = nco_q.epoch + 1'b1;
      end else begin
        nco_d.chip = skip_chip_sum[CHIP_W-1:0];
      end
    end else if ((op_q == OP_SKIP) && (skip_step_q == 2'd2)) begin
      nco_d.ms_in_bit = (skip_ms >= (MS_W + 1)'(MS_IN_BIT)) ? MS_W'(skip_ms - (MS_W + 1)'(MS_IN_BIT))
                                                          : MS_W'(skip_ms);
      nco_d.behind = (skip_raise == '0) && nco_q.behind && !skip_wrap_q;
      nco_d.ahead = 1'b0;
      nco_d.started = 1'b0;
      nco_d.invalid = 1'b1;
      events_d.skipped = 1'b1;
      if (nco_q.rate_pend && !($signed(act_q.ctx.rate_b.target - skip_last) > 0)) begin
        nco_d.rate_pend = 1'b0;
        nco_d.rate_applied = act_q.rate_req;
        events_d.rate_late = 1'b1;
      end
      if (nco_q.mode_pend && !($signed(act_q.ctx.mode.target - skip_last) > 0)) begin
        nco_d.mode_pend = 1'b0;
        nco_d.mode_applied = act_q.mode_req;
        events_d.mode_late = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_q <= '0;
      events_q <= '0;
      skip_wrap_q <= 1'b0;
    end else begin
      nco_q <= nco_d;
      events_q <= events_d;
      if ((op_q == OP_SKIP) && (skip_step_q == 2'd1)) begin
        skip_wrap_q <= !skip_chip_wrap[SKIP_PROD_W-FRAC_W+1];
      end
    end
  end

  // SAMPLE PATH
  corr_lane_t   [1:0] lane_q;
  iq_t          [1:0] sample_q;
  logic               lane_valid_q;
  corr_rot_t    [1:0] rot;
  corr_rot_t    [1:0] rot_q;
  corr_acc_ev_t       ev_d;
  corr_acc_ev_t       ev_q;
  epl_t               acc_total;
  epl_t               acc_partial;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
      sample_q <= '0;
      lane_valid_q <= 1'b0;
      rot_q <= '0;
      ev_q <= '0;
    end else begin
      lane_valid_q <= processing;
      lane_q <= lane;
      sample_q <= pair1_q;
      rot_q <= rot;
      ev_q <= ev_d;
    end
  end

  for (genvar l = 0; l < 2; l++) begin : g_lane
    lmk_corr_lane u_lane (
        .sample_i(sample_q[l]),
        .lane_i  (lane_q[l]),
        .window_i(act_win_q),
        .rot_o   (rot[l])
    );
  end

  always_comb begin
    ev_d = '0;
    if (lane_valid_q) begin
      ev_d.valid = lane_q[0].epoch || lane_q[1].epoch;
      ev_d.lane = lane_q[1].epoch;
      ev_d.dump = lane_q[0].dump || lane_q[1].dump;
      ev_d.restart = lane_q[0].restart || lane_q[1].restart;
      ev_d.take_partial = lane_q[0].take_partial || lane_q[1].take_partial;
      ev_d.integrate = {lane_q[1].integrate, lane_q[0].integrate};
    end
  end

  lmk_corr_acc u_acc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .set_i    (set_q),
      .clear_i  (at_decide && (op_q == OP_STATUS)),
      .ev_i     (ev_q),
      .rot_i    (rot_q),
      .total_o  (acc_total),
      .partial_o(acc_partial)
  );

  // DUMP STAGING
  dump_t                           stage_q;
  logic                            dump_lane;
  logic                            dump_now;
  /* verilator lint_off UNUSEDSIGNAL */
  corr_nco_t                       dump_mid;
  corr_lane_t                      dump_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [SAMPLE_INDEX_W-1:0] dump_index;
  logic       [        TIME_W-1:0] dump_offset;
  dump_t                           dump_q;

  assign dump_now = processing && (lane[0].dump || lane[1].dump);
  assign dump_lane = lane[1].dump;
  assign dump_mid = mid[dump_lane];
  assign dump_info = lane[dump_lane];
  assign dump_index = {pair_index_q, dump_lane};
  assign dump_offset = (band == BAND_GLO) ? TIME_W'({dump_index, 1'b0}) : TIME_W'({dump_index, 2'b00});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      dump_q  <= '0;
    end else begin
      if (dump_now) begin
        stage_q.valid <= 1'b1;
        stage_q.kind <= DUMP_KIND_DUMP;
        stage_q.status <= STATUS_NONE;
        stage_q.slot <= act_q.slot;
        stage_q.generation <= act_q.generation;
        stage_q.band <= band;
        // The offset is ORed in, as the base time is a whole block with its low bits clear
        stage_q.sample_time <= base_time_q | dump_offset;
        stage_q.epoch <= dump_info.epoch_raised;
        stage_q.int_len <= dump_info.int_len;
        stage_q.profile <= dump_info.profile;
        stage_q.rate_applied <= dump_mid.rate_applied;
        stage_q.mode_applied <= dump_mid.mode_applied;
        stage_q.carr_rate <= dump_mid.carr_rate;
        stage_q.code_rate <= dump_mid.code_rate;
        stage_q.flags <= dump_info.flags;
      end else if (at_decide && (op_q == OP_STATUS)) begin
        stage_q <= '0;
        stage_q.valid <= 1'b1;
        stage_q.kind <= DUMP_KIND_STATUS;
        stage_q.status <= status_q;
        stage_q.slot <= act_q.slot;
        stage_q.generation <= act_q.generation;
        stage_q.band <= band;
        stage_q.sample_time <= (band == BAND_GLO) ? (full_block << 7) : (full_block << 8);
        stage_q.epoch <= act_q.ctx.code.epoch;
      end else if (at_dump) begin
        stage_q.valid <= 1'b0;
      end
      if (ev_q.valid && ev_q.dump) begin
        stage_q.total   <= acc_total;
        stage_q.partial <= stage_q.flags.partial_valid ? acc_partial : '0;
      end

      if (at_dump && stage_q.valid) begin
        dump_q <= stage_q;
      end else if (dump_ready_i) begin
        dump_q.valid <= 1'b0;
      end
    end
  end

  assign dump_o = dump_q;

  // MEASUREMENT LATCH
  logic      latch_now;
  logic      latch_lane;
  /* verilator lint_off UNUSEDSIGNAL */
  corr_nco_t latch_mid;
  /* verilator lint_on UNUSEDSIGNAL */
  latch_t    latch_q;

  assign latch_now  = processing && tic_hit_q && (pair_index_q == tic_index_q[SAMPLE_INDEX_W-1:1]);
  assign latch_lane = tic_index_q[0];
  assign latch_mid  = mid[latch_lane];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q <= '0;
    end else if (latch_now) begin
      latch_q.valid <= 1'b1;
      latch_q.slot <= act_q.slot;
      latch_q.generation <= act_q.generation;
      latch_q.band <= band;
      latch_q.tic_number <= tic_number_q;
      latch_q.epoch <= latch_mid.epoch;
      latch_q.chip <= latch_mid.chip;
      latch_q.code_frac <= latch_mid.code_frac;
      latch_q.ms_in_bit <= !latch_mid.behind ? latch_mid.ms_in_bit
                         : (latch_mid.ms_in_bit == '0) ? MS_W'(MS_IN_BIT - 1)
                         : latch_mid.ms_in_bit - 1'b1;
      latch_q.carr_cycles <= latch_mid.carr_phase[PHASE64_W-1:FRAC_W];
      latch_q.carr_frac <= latch_mid.carr_phase[FRAC_W-1:0];
      latch_q.carr_rate <= latch_mid.carr_rate;
      latch_q.code_rate <= latch_mid.code_rate;
    end else if (latch_ready_i) begin
      latch_q.valid <= 1'b0;
    end
  end

  assign latch_o = latch_q;

  // STORE
  ctx_store_t store_q;
  logic       store_write;
  logic       advanced;

  assign store_write = (op_q == OP_WAIT) || (op_q == OP_PROCESS) || (op_q == OP_SKIP);
  assign advanced = (op_q == OP_PROCESS) || (op_q == OP_SKIP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
      ahead_q <= '0;
      partial_valid_q <= '0;
    end else if (at_store && act_q.valid) begin
      store_q.valid <= 1'b1;
      store_q.slot <= act_q.slot;
      store_q.write <= store_write;
      store_q.events <= events_q;
      store_q.state.carr.cycles <= nco_q.carr_phase[PHASE64_W-1:FRAC_W];
      store_q.state.carr.frac <= nco_q.carr_phase[FRAC_W-1:0];
      store_q.state.rates.carr_rate <= nco_q.carr_rate;
      store_q.state.rates.code_rate <= nco_q.code_rate;
      store_q.state.code.epoch <= nco_q.epoch;
      store_q.state.code.frac <= nco_q.code_frac;
      store_q.state.ctrl.next_block <= advanced ? block_q + 1'b1 : act_q.ctx.ctrl.next_block;
      store_q.state.ctrl.chip <= nco_q.chip;
      store_q.state.ctrl.ms_in_bit <= nco_q.ms_in_bit;
      store_q.state.ctrl.dump_cnt <= nco_q.dump_cnt;
      store_q.state.ctrl.part_cnt <= nco_q.part_cnt;
      store_q.state.ctrl.behind <= nco_q.behind;
      store_q.state.ctrl.rate_applied <= nco_q.rate_applied;
      store_q.state.ctrl.mode_applied <= nco_q.mode_applied;
      store_q.state.ctrl.started <= nco_q.started;
      store_q.state.ctrl.first <= nco_q.first;
      store_q.state.ctrl.invalid <= nco_q.invalid;
      store_q.state.ctrl.int_len <= nco_q.int_len;
      store_q.state.ctrl.spacing <= nco_q.spacing;
      store_q.state.ctrl.partial <= nco_q.partial;
      store_q.state.ctrl.wipe <= nco_q.wipe;
      store_q.state.ctrl.profile <= nco_q.profile;
      ahead_q[set_q] <= store_write && nco_q.ahead;
      partial_valid_q[set_q] <= store_write && nco_q.partial_valid;
    end else begin
      store_q.valid <= 1'b0;
    end
  end

  assign store_o = store_q;

  // ASSERTIONS
  `LMK_ASSERT_KNOWN(store_valid_known, store_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(dump_valid_known, dump_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(latch_valid_known, latch_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(dump_handshake, dump_o.valid, dump_ready_i, dump_o, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(latch_handshake, latch_o.valid, latch_ready_i, latch_o, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(cgen_handshake, cgen_req_o.valid, cgen_gnt_i, cgen_req_o, clk_i, rst_ni)
  `LMK_ASSERT(
      load_slot,
      load_i.valid |-> (load_i.slot == SLOT_W'(NUM_ENGINE * 32'(PHASE_W'(time_i.phase + 1'b1)) + ENGINE)),
      clk_i, rst_ni)
  `LMK_ASSERT(load_on_cycle, load_i.valid |-> (time_i.cycle == CYCLE_W'(LOAD_CYCLE)), clk_i, rst_ni)
  `LMK_ASSERT(store_on_cycle, store_o.valid |-> (time_i.cycle == CYCLE_W'(STORE_CYCLE)), clk_i,
              rst_ni)
  `LMK_ASSERT(store_once, store_o.valid |=> !store_o.valid, clk_i, rst_ni)
  `LMK_ASSERT(dump_holding_free, (at_dump && stage_q.valid) |-> !dump_q.valid, clk_i, rst_ni)
  `LMK_ASSERT(dump_once_per_block, dump_now |-> !stage_q.valid, clk_i, rst_ni)
  `LMK_ASSERT(dump_after_store, (dump_o.valid && !$past(dump_o.valid)
                                ) |-> (time_i.cycle == CYCLE_W'(DUMP_CYCLE)), clk_i, rst_ni)
  `LMK_ASSERT(latch_holding_free, latch_now |-> !latch_q.valid, clk_i, rst_ni)
  `LMK_ASSERT(one_epoch_per_pair, processing |-> !(lane[0].epoch && lane[1].epoch), clk_i, rst_ni)
  `LMK_ASSERT(
      epoch_once,
      processing |-> !(after[1].ahead && (lane[1].epoch || lane[0].epoch) && !lane[1].epoch),
      clk_i, rst_ni)
  `LMK_ASSERT(window_ready, (at_start && (op_d == OP_PROCESS)) |-> act_win_valid_q, clk_i, rst_ni)
  `LMK_ASSERT(window_span,
              processing |-> (nco_q.wpos < WPOS_W'(CODE_WIN - 1)) && (nco_q.wpos != '0), clk_i,
              rst_ni)
  `LMK_ASSERT(
      skip_one_epoch,
      ((op_q == OP_SKIP) && (skip_step_q == 2'd1)) |-> !skip_chip_wrap[SKIP_PROD_W-FRAC_W+1] || (skip_chip_sum < (SKIP_PROD_W - FRAC_W + 2)'(act_len)),
      clk_i, rst_ni)
  `LMK_ASSERT(step_no_double_behind,
              processing |-> !(mid[0].behind && nco_q.behind && lane[0].rate_hit), clk_i, rst_ni)
  `LMK_ASSERT(
      dump_offset_clear,
      dump_now |-> ((band == BAND_GLO) ? (base_time_q[6:0] == '0) : (base_time_q[7:0] == '0)),
      clk_i, rst_ni)
  `LMK_ASSERT(epoch_step_lane0, after[0].epoch == epoch_stepped(nco_q.epoch, epoch_step[0]), clk_i,
              rst_ni)
  `LMK_ASSERT(epoch_step_lane1, after[1].epoch == epoch_stepped(after[0].epoch, epoch_step[1]),
              clk_i, rst_ni)
  `LMK_ASSERT(pair_epoch_match, pair_epoch == after[1].epoch, clk_i, rst_ni)
  `LMK_ASSERT(lane1_rate_target, rate_target1 == (after[0].epoch == act_q.ctx.rate_b.target),
              clk_i, rst_ni)
  `LMK_ASSERT(lane1_mode_target, mode_target1 == (after[0].epoch == act_q.ctx.mode.target), clk_i,
              rst_ni)
  `LMK_COVER(cover_epoch_lane1, processing && lane[1].epoch, clk_i, rst_ni)
  `LMK_COVER(cover_skip, op_q == OP_SKIP, clk_i, rst_ni)
  `LMK_COVER(cover_latch, latch_now, clk_i, rst_ni)

endmodule
