// Slot scheduler: round timing, SECDED context banks, slot lifecycle, request ports, clone and scrubber.
module lmk_sched
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_sched_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           glo_done_i,
    input  logic          [   BLOCK_W-1:0] gps_newest_i,
    input  logic          [   BLOCK_W-1:0] glo_newest_i,
    output sched_time_t                    time_o,
    output round_ahead_t                   round_ahead_o,
    output ctx_load_t     [NUM_ENGINE-1:0] load_o,
    input  ctx_store_t    [NUM_ENGINE-1:0] store_i,
    input  slot_req_t                      slot_req_i,
    output logic                           slot_req_ready_o,
    output slot_rsp_t                      slot_rsp_o,
    output slot_status_t  [  NUM_SLOT-1:0] slot_status_o,
    input  slot_clear_t                    slot_clear_i,
    input  sched_cfg_t                     cfg_i,
    output sched_status_t                  status_o,
    output logic                           init_done_o,
    output logic                           overrun_o,
    output logic                           double_error_o,
    output logic                           late_o,
    output logic                           slot_stop_o,
    output logic          [  NUM_SLOT-1:0] slot_running_o,
    output logic          [  NUM_SLOT-1:0] slot_rate_hw_o,
    input  rate_commit_t                   rate_commit_i,
    output logic                           rate_commit_ready_o,
    output commit_rsp_t                    rate_commit_rsp_o,
    input  mode_commit_t                   mode_commit_i,
    output logic                           mode_commit_ready_o,
    output commit_rsp_t                    mode_commit_rsp_o,
    output logic                           commit_refused_o,
    input  clone_req_t                     clone_i,
    output clone_status_t                  clone_status_o,
    output clone_event_t                   clone_event_o,
    output logic                           clone_end_o
);

  `include "lmk_assert.svh"

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned ENGINE_COUNT_W = $clog2(NUM_ENGINE + 1);
  localparam int unsigned LATE_COUNT_W = $clog2(2 * NUM_ENGINE + 1);

  bank_ctl_t                       bank_ctl;
  logic                            copy;
  slot_life_t     [  NUM_SLOT-1:0] life;
  bank_err_t      [NUM_ENGINE-1:0] bank_err;
  agent_rsp_t     [NUM_ENGINE-1:0] bank_rsp;
  host_life_t                      host_life;
  clone_seq_req_t                  clone_seq_req;
  logic                            clone_seq_ready;
  clone_seq_rsp_t                  clone_seq_rsp;
  ctx_t                            clone_words;
  clone_reserve_t                  clone_reserve;

  logic           [  NUM_SLOT-1:0] slot_fault;
  logic           [  NUM_SLOT-1:0] slot_rate_late;
  logic           [  NUM_SLOT-1:0] slot_mode_late;
  logic           [  NUM_SLOT-1:0] slot_stop;

  agent_req_t                      host_req;
  agent_req_t                      scrub_req;
  agent_req_t                      agent_req;
  agent_rsp_t                      agent_rsp;
  agent_rsp_t                      host_rsp;
  logic                            scrub_done;
  logic                            agent_busy_q;
  logic                            agent_scrub_q;  // scrubber owns the access in progress
  logic                            agent_last_scrub_q;
  logic                            agent_scrub;

  // ROUND TIMING
  lmk_sched_seq u_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .glo_done_i (glo_done_i),
      .time_o     (time_o),
      .ahead_o    (round_ahead_o),
      .bank_ctl_o (bank_ctl),
      .copy_o     (copy),
      .init_done_o(init_done_o),
      .overrun_o  (overrun_o)
  );

  // CONTEXT BANKS
  for (genvar engine = 0; engine < NUM_ENGINE; engine++) begin : g_bank
    slot_life_t [SLOTS_PER_BANK-1:0] bank_life;

    for (genvar phase = 0; phase < SLOTS_PER_BANK; phase++) begin : g_life
      assign bank_life[phase] = life[phase*NUM_ENGINE+engine];
    end

    lmk_sched_bank #(
        .ENGINE(engine)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ctl_i        (bank_ctl),
        .life_i       (bank_life),
        .load_o       (load_o[engine]),
        .store_valid_i(store_i[engine].valid),
        .store_slot_i (store_i[engine].slot),
        .store_write_i(store_i[engine].write),
        .store_state_i(store_i[engine].state),
        .agent_req_i  (agent_req),
        .agent_rsp_o  (bank_rsp[engine]),
        .err_o        (bank_err[engine])
    );
  end

  // LIFECYCLE
  lmk_sched_life u_life (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (load_o),
      .store_i      (store_i),
      .err_i        (bank_err),
      .host_i       (host_life),
      .slot_clear_i (slot_clear_i),
      .copy_i       (copy),
      .life_o       (life),
      .slot_status_o(slot_status_o),
      .running_o    (slot_running_o),
      .fault_o      (slot_fault),
      .rate_late_o  (slot_rate_late),
      .mode_late_o  (slot_mode_late),
      .stop_o       (slot_stop)
  );

  // Rate channel owner of each slot as taken at arm, for the aiding intake
  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_rate_hw
    assign slot_rate_hw_o[slot] = life[slot].rate_hw;
  end

  // REQUEST PORTS
  lmk_sched_host u_host (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_o),
      .slot_req_i         (slot_req_i),
      .slot_req_ready_o   (slot_req_ready_o),
      .slot_rsp_o         (slot_rsp_o),
      .life_i             (life),
      .gps_newest_i       (gps_newest_i),
      .glo_newest_i       (glo_newest_i),
      .rate_commit_i      (rate_commit_i),
      .rate_commit_ready_o(rate_commit_ready_o),
      .rate_commit_rsp_o  (rate_commit_rsp_o),
      .mode_commit_i      (mode_commit_i),
      .mode_commit_ready_o(mode_commit_ready_o),
      .mode_commit_rsp_o  (mode_commit_rsp_o),
      .commit_refused_o   (commit_refused_o),
      .clone_req_i        (clone_seq_req),
      .clone_ready_o      (clone_seq_ready),
      .clone_rsp_o        (clone_seq_rsp),
      .clone_words_i      (clone_words),
      .clone_reserve_i    (clone_reserve),
      .agent_req_o        (host_req),
      .agent_rsp_i        (host_rsp),
      .life_o             (host_life)
  );

  // CLONE
  lmk_sched_clone u_clone (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clone_i    (clone_i),
      .store_i    (store_i),
      .life_i     (life),
      .seq_req_o  (clone_seq_req),
      .seq_ready_i(clone_seq_ready),
      .seq_rsp_i  (clone_seq_rsp),
      .words_o    (clone_words),
      .reserve_o  (clone_reserve),
      .status_o   (clone_status_o),
      .event_o    (clone_event_o),
      .end_o      (clone_end_o)
  );

  // SCRUBBER
  lmk_sched_scrub u_scrub (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done_o),
      .cfg_i       (cfg_i),
      .agent_req_o (scrub_req),
      .agent_done_i(scrub_done)
  );

  // SHARED AGENT
  // Host and scrubber alternate when both wait, and the owner keeps the agent until done.
  assign agent_scrub = agent_busy_q ? agent_scrub_q
      : (scrub_req.valid && (!host_req.valid || !agent_last_scrub_q));
  assign agent_req = agent_scrub ? scrub_req : host_req;
  // An idle request can carry the engine number of a refused slot, which lies past the banks.
  assign agent_rsp = agent_req.valid
      ? ((agent_req.engine < ENGINE_W'(NUM_ENGINE)) ? bank_rsp[agent_req.engine] : '0) : '0;

  // The bank's done goes to the owner alone. A host waiting behind a scrub would otherwise take
  // the scrub's done as its own and answer a write that never reached the bank.
  always_comb begin
    host_rsp = agent_rsp;
    host_rsp.done = agent_rsp.done && !agent_scrub;
  end

  assign scrub_done = agent_rsp.done && agent_scrub;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_busy_q <= 1'b0;
      agent_scrub_q <= 1'b0;
      agent_last_scrub_q <= 1'b0;
    end else if (agent_req.valid && agent_rsp.done) begin
      agent_busy_q <= 1'b0;
      agent_last_scrub_q <= agent_scrub;
    end else if (agent_req.valid) begin
      agent_busy_q  <= 1'b1;
      agent_scrub_q <= agent_scrub;
    end
  end

  // EVENT COUNTERS
  // Three stages: event bits, per-cycle counts, saturating sums.
  logic [    NUM_ENGINE-1:0] corrected_q;
  logic [    NUM_ENGINE-1:0] fault_q;
  logic [  2*NUM_ENGINE-1:0] late_q;
  logic                      stop_q;
  logic                      fault_any_q;  // equals |fault_q
  logic                      late_any_q;  // equals |late_q
  logic                      overrun_q;
  logic [ENGINE_COUNT_W-1:0] corrected_count_q;
  logic [ENGINE_COUNT_W-1:0] fault_count_q;
  logic [  LATE_COUNT_W-1:0] late_count_q;
  logic                      overrun_count_q;
  logic [       COUNT_W-1:0] corrected_total_q;
  logic [       COUNT_W-1:0] uncorrected_total_q;
  logic [       COUNT_W-1:0] late_total_q;
  logic [       COUNT_W-1:0] overrun_total_q;

  function automatic logic [COUNT_W-1:0] saturate(input logic [COUNT_W-1:0] total,
                                                  input logic [LATE_COUNT_W-1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, total} + (COUNT_W + 1)'(step);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= '0;
      fault_q <= '0;
      late_q <= '0;
      stop_q <= 1'b0;
      fault_any_q <= 1'b0;
      late_any_q <= 1'b0;
      overrun_q <= 1'b0;
      corrected_count_q <= '0;
      fault_count_q <= '0;
      late_count_q <= '0;
      overrun_count_q <= 1'b0;
      corrected_total_q <= '0;
      uncorrected_total_q <= '0;
      late_total_q <= '0;
      overrun_total_q <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINE; engine++) begin
        corrected_q[engine] <= bank_err[engine].valid && bank_err[engine].corrected;
        fault_q[engine] <= 1'b0;
        late_q[2*engine] <= 1'b0;
        late_q[2*engine+1] <= 1'b0;
        for (int phase = 0; phase < NUM_PHASE; phase++) begin
          if (slot_fault[phase*NUM_ENGINE+engine]) begin
            fault_q[engine] <= 1'b1;
          end
          if (slot_rate_late[phase*NUM_ENGINE+engine]) begin
            late_q[2*engine] <= 1'b1;
          end
          if (slot_mode_late[phase*NUM_ENGINE+engine]) begin
            late_q[2*engine+1] <= 1'b1;
          end
        end
      end
      stop_q <= |slot_stop;
      fault_any_q <= |slot_fault;
      late_any_q <= |{slot_rate_late, slot_mode_late};
      overrun_q <= overrun_o;

      corrected_count_q <= ENGINE_COUNT_W'($countones(corrected_q));
      fault_count_q <= ENGINE_COUNT_W'($countones(fault_q));
      late_count_q <= LATE_COUNT_W'($countones(late_q));
      overrun_count_q <= overrun_q;

      corrected_total_q <= saturate(corrected_total_q, LATE_COUNT_W'(corrected_count_q));
      uncorrected_total_q <= saturate(uncorrected_total_q, LATE_COUNT_W'(fault_count_q));
      late_total_q <= saturate(late_total_q, late_count_q);
      overrun_total_q <= saturate(overrun_total_q, LATE_COUNT_W'(overrun_count_q));
    end
  end

  assign double_error_o = fault_any_q;
  assign late_o = late_any_q;
  assign slot_stop_o = stop_q;

  // STATUS
  logic [BLOCK_W-1:0] gps_newest_q;
  logic [BLOCK_W-1:0] glo_newest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gps_newest_q <= '1;
      glo_newest_q <= '1;
    end else begin
      gps_newest_q <= gps_newest_i;
      glo_newest_q <= glo_newest_i;
    end
  end

  assign status_o.gps_block = gps_newest_q;
  assign status_o.glo_block = glo_newest_q;
  assign status_o.init_done = init_done_o;
  assign status_o.corrected = corrected_total_q;
  assign status_o.uncorrected = uncorrected_total_q;
  assign status_o.late = late_total_q;
  assign status_o.overruns = overrun_total_q;

  // ASSERTIONS
  `LMK_ASSERT(a_fault_any, fault_any_q == (|fault_q), clk_i, rst_ni)
  `LMK_ASSERT(a_late_any, late_any_q == (|late_q), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_time_known, time_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_ready_known, slot_req_ready_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_rsp_valid_known, slot_rsp_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_slot_req_hold, slot_req_i.valid, slot_req_ready_o, slot_req_i, clk_i,
                        rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_rate_commit_hold, rate_commit_i.valid, rate_commit_ready_o,
                        rate_commit_i, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_mode_commit_hold, mode_commit_i.valid, mode_commit_ready_o,
                        mode_commit_i, clk_i, rst_ni)
  `LMK_ASSERT(
      a_refused_with_rsp,
      commit_refused_o |-> ((rate_commit_rsp_o.valid && rate_commit_rsp_o.refused) || (mode_commit_rsp_o.valid && mode_commit_rsp_o.refused)),
      clk_i, rst_ni)
  `LMK_ASSERT(a_one_rsp, $onehot0({slot_rsp_o.valid, rate_commit_rsp_o.valid,
                                   mode_commit_rsp_o.valid}), clk_i, rst_ni)
  `LMK_ASSERT(a_host_done_owned, host_rsp.done |-> $past(agent_req.valid && !agent_scrub), clk_i,
              rst_ni)
  `LMK_ASSERT(a_scrub_done_owned, scrub_done |-> $past(agent_req.valid && agent_scrub), clk_i,
              rst_ni)
  `LMK_ASSERT(a_agent_bank_range, agent_req.valid |-> (agent_req.engine < ENGINE_W'(NUM_ENGINE)),
              clk_i, rst_ni)

  for (genvar engine = 0; engine < NUM_ENGINE; engine++) begin : g_check
    `LMK_ASSERT_KNOWN(a_load_known, load_o[engine].valid, clk_i, rst_ni)
    `LMK_ASSERT(a_load_phase,
                load_o[engine].valid |-> ((time_o.cycle == CYCLE_W'(LOAD_CYCLE)) && (slot_phase(
                    load_o[engine].slot
                ) == time_o.phase + 1'b1) && (slot_engine(
                    load_o[engine].slot
                ) == ENGINE_W'(engine))),
                clk_i, rst_ni)
    `LMK_PROVE(p_load_phase,
               !load_o[engine].valid || ((time_o.cycle == CYCLE_W'(LOAD_CYCLE)) && (slot_phase(
               load_o[engine].slot) == time_o.phase + 1'b1)), clk_i, rst_ni)
    `LMK_ASSERT(a_store_owner,
                store_i[engine].valid |-> (slot_engine(store_i[engine].slot) == ENGINE_W'(engine)),
                clk_i, rst_ni)
    `LMK_PROVE(p_store_owner, !store_i[engine].valid || (slot_engine(store_i[engine].slot
               ) == ENGINE_W'(engine)), clk_i, rst_ni)
  end

  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_slot_check
    localparam int unsigned ENGINE = slot % NUM_ENGINE;
    logic loaded_q;  // loaded since the last round start

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loaded_q <= 1'b0;
      end else if (time_o.round_start) begin
        loaded_q <= load_o[ENGINE].valid && (load_o[ENGINE].slot == SLOT_W'(slot));
      end else if (load_o[ENGINE].valid && (load_o[ENGINE].slot == SLOT_W'(slot))) begin
        loaded_q <= 1'b1;
      end
    end

    `LMK_ASSERT(a_load_once,
                (load_o[ENGINE].valid && (load_o[ENGINE].slot == SLOT_W'(slot))) |-> !loaded_q,
                clk_i, rst_ni)
  end

endmodule
