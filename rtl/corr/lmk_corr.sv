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

  // ROUND TIME
  logic [PHASE_W+CYCLE_W-1:0] time_q;
  logic                       time_new;
  logic                       at_start;
  logic                       at_decide;
  logic                       at_tic;
  logic                       at_store;
  logic                       at_dump;
  logic                       at_swap;

  assign time_new = time_i.running
                 && (time_i.round_start || ({time_i.phase, time_i.cycle} != time_q));
  assign at_start = time_new && (time_i.cycle == CYCLE_W'(0));
  assign at_decide = time_new && (time_i.cycle == CYCLE_W'(1));
  assign at_tic = time_new && (time_i.cycle == CYCLE_W'(2));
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
  ctx_load_t                 act_q;
  logic      [CODE_WIN-1:0] act_win_q;
  logic                     act_win_valid_q;
  logic      [ PHASE_W-1:0] set_q;
  logic      [  RING_W-1:0] ring;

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

  // BLOCK DECISION AND SKIP
  corr_op_e                          op_d;
  corr_op_e                          op_q;
  status_code_e                      status_d;
  status_code_e                      status_q;
  logic                              start_d;
  logic         [       BLOCK_W-1:0] block_q;
  logic         [        TIME_W-1:0] block_time;
  logic                              tic_hit;
  logic         [SAMPLE_INDEX_W-1:0] tic_index;
  logic         [              15:0] tic_number;
  logic                              skip_apply;
  corr_nco_t                         skip_state;
  ctx_event_t                        skip_events;
  corr_nco_t                         nco_q;
  ctx_event_t                        events_q;
  logic         [2:0][EPOCH_W-1:0]   rate_target_less;
  logic         [2:0][EPOCH_W-1:0]   mode_target_less;

  lmk_corr_block u_block (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .at_start_i    (at_start),
      .at_decide_i   (at_decide),
      .at_tic_i      (at_tic),
      .act_i         (act_q),
      .bus_block_i   (bus_i[ring].block),
      .sample_count_i(sample_count_i),
      .tic_i         (tic_i),
      .rate_target_less_i(rate_target_less),
      .mode_target_less_i(mode_target_less),
      .nco_i         (nco_q),
      .events_i      (events_q),
      .op_d_o        (op_d),
      .status_d_o    (status_d),
      .start_d_o     (start_d),
      .op_o          (op_q),
      .status_o      (status_q),
      .block_o       (block_q),
      .block_time_o  (block_time),
      .tic_hit_o     (tic_hit),
      .tic_index_o   (tic_index),
      .tic_number_o  (tic_number),
      .skip_apply_o  (skip_apply),
      .skip_state_o  (skip_state),
      .skip_events_o (skip_events)
  );

  // SAMPLE PAIRS
  // Pair c of the bus is stepped on cycle c + 3, after the decision and the TIC compare.
  logic [       2:0] pair_valid_q;
  iq_t  [       1:0] pair0_q;
  iq_t  [       1:0] pair1_q;
  iq_t  [       1:0] pair2_q;
  logic [PAIR_W-1:0] pair_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= '0;
      pair0_q <= '0;
      pair1_q <= '0;
      pair2_q <= '0;
      pair_index_q <= '0;
    end else begin
      pair_valid_q <= {pair_valid_q[1:0], time_new && (time_i.cycle < CYCLE_W'(PAIRS_PER_BLOCK))};
      pair0_q <= bus_i[ring].sample;
      pair1_q <= pair0_q;
      pair2_q <= pair1_q;
      if (pair_valid_q[2]) begin
        pair_index_q <= pair_index_q + 1'b1;
      end else if (at_start) begin
        pair_index_q <= '0;
      end
    end
  end

  // NCO STATE
  logic                     processing;
  corr_nco_t  [        1:0] mid;
  corr_lane_t [        1:0] lane;
  logic       [    CYC_W-1:0] pair_cycles;
  logic       [NUM_PHASE-1:0] ahead_q;
  logic       [NUM_PHASE-1:0] partial_valid_q;

  assign processing = (op_q == OP_PROCESS) && pair_valid_q[2];

  lmk_corr_nco u_nco (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .prepare_i         (at_start),
      .load_i            (at_decide),
      .swap_i            (at_swap),
      .next_rate_target_i(next_q.ctx.rate_b.target),
      .next_mode_target_i(next_q.ctx.mode.target),
      .next_epoch_i      (next_q.ctx.code.epoch),
      .act_i             (act_q),
      .ahead_i           (ahead_q[set_q]),
      .partial_valid_i   (partial_valid_q[set_q]),
      .op_d_i            (op_d),
      .status_d_i        (status_d),
      .start_d_i         (start_d),
      .processing_i      (processing),
      .skip_apply_i      (skip_apply),
      .skip_state_i      (skip_state),
      .skip_events_i     (skip_events),
      .rate_target_less_o(rate_target_less),
      .mode_target_less_o(mode_target_less),
      .nco_o             (nco_q),
      .pair_cycles_o     (pair_cycles),
      .events_o          (events_q),
      .mid_o             (mid),
      .lane_o            (lane)
  );

  // SAMPLE PATH
  corr_lane_t   [1:0] lane_q;
  iq_t          [1:0] sample_q;
  logic               lane_valid_q;
  corr_rot_t    [1:0] rot;
  corr_acc_ev_t       ev_d;
  corr_acc_ev_t       ev_q;
  epl_t               acc_total;
  epl_t               acc_partial;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
      sample_q <= '0;
      lane_valid_q <= 1'b0;
      ev_q <= '0;
    end else begin
      lane_valid_q <= processing;
      lane_q <= lane;
      sample_q <= pair2_q;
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
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .set_i      (set_q),
      .advance_i  (at_swap && (set_q != time_i.phase + 1'b1)),
      .clear_i    (at_tic && (op_q == OP_STATUS)),
      .ev_i       (ev_q),
      .rot_i      (rot),
      .integrate_i(ev_d.integrate),
      .total_o    (acc_total),
      .partial_o  (acc_partial)
  );

  // DUMP AND LATCH STAGING
  lmk_corr_stage u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .at_status_i  (at_tic),
      .at_dump_i    (at_dump),
      .act_i        (act_q),
      .mid_i        (mid),
      .lane_i       (lane),
      .processing_i (processing),
      .pair_cycles_i(pair_cycles),
      .pair_index_i (pair_index_q),
      .op_i         (op_q),
      .status_i     (status_q),
      .block_time_i (block_time),
      .tic_hit_i    (tic_hit),
      .tic_index_i  (tic_index),
      .tic_number_i (tic_number),
      .acc_take_i   (ev_q.valid && ev_q.dump),
      .acc_total_i  (acc_total),
      .acc_partial_i(acc_partial),
      .dump_o       (dump_o),
      .dump_ready_i (dump_ready_i),
      .latch_o      (latch_o),
      .latch_ready_i(latch_ready_i)
  );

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
      store_q.pending <= store_write && nco_q.ahead;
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
      // The pending epoch stays here, as the CTRL word has no room for it
      ahead_q[set_q] <= store_write && nco_q.ahead;
      partial_valid_q[set_q] <= store_write && nco_q.partial_valid;
    end else begin
      store_q.valid <= 1'b0;
    end
  end

  assign store_o = store_q;

  // ASSERTIONS
  `LMK_ASSERT_KNOWN(store_valid_known, store_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(cgen_handshake, cgen_req_o.valid, cgen_gnt_i, cgen_req_o, clk_i, rst_ni)
  `LMK_ASSERT(
      load_slot,
      load_i.valid |-> (load_i.slot == SLOT_W'(NUM_ENGINE * 32'(PHASE_W'(time_i.phase + 1'b1)) + ENGINE)),
      clk_i, rst_ni)
  `LMK_ASSERT(load_on_cycle, load_i.valid |-> (time_i.cycle == CYCLE_W'(LOAD_CYCLE)), clk_i, rst_ni)
  `LMK_ASSERT(store_on_cycle, store_o.valid |-> (time_i.cycle == CYCLE_W'(STORE_CYCLE)), clk_i,
              rst_ni)
  `LMK_ASSERT(store_once, store_o.valid |=> !store_o.valid, clk_i, rst_ni)
  `LMK_ASSERT(store_pending_written, store_o.pending |-> store_o.write, clk_i, rst_ni)
  `LMK_ASSERT(dump_after_store, (dump_o.valid && !$past(dump_o.valid)
                                ) |-> (time_i.cycle == CYCLE_W'(DUMP_CYCLE)), clk_i, rst_ni)
  `LMK_ASSERT(window_ready, (at_decide && (op_d == OP_PROCESS)) |-> act_win_valid_q, clk_i,
              rst_ni)

endmodule
