// Lifecycle, request numbers and sticky flags of the 48 slots.
module lmk_sched_life
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  ctx_load_t    [NUM_ENGINE-1:0] load_i,
    input  ctx_store_t   [NUM_ENGINE-1:0] store_i,
    input  bank_err_t    [NUM_ENGINE-1:0] err_i,
    input  host_life_t                    host_i,
    input  slot_clear_t                   slot_clear_i,
    input  logic                          copy_i,
    output slot_life_t   [  NUM_SLOT-1:0] life_o,
    output slot_status_t [  NUM_SLOT-1:0] slot_status_o,
    output logic         [  NUM_SLOT-1:0] running_o,
    output logic         [  NUM_SLOT-1:0] fault_o,        // newly faulted by a double-bit error
    output logic         [  NUM_SLOT-1:0] rate_late_o,
    output logic         [  NUM_SLOT-1:0] mode_late_o,
    output logic         [  NUM_SLOT-1:0] stop_o          // start missed or resync lost
);

  `include "lmk_assert.svh"

  localparam int unsigned FLAG_W = 6;
  localparam int unsigned FLAG_START_MISSED = 5;
  localparam int unsigned FLAG_RATE_LATE = 4;
  localparam int unsigned FLAG_MODE_LATE = 3;
  localparam int unsigned FLAG_REFUSED = 2;
  localparam int unsigned FLAG_FAULT = 1;
  localparam int unsigned FLAG_RESYNC = 0;

  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_slot
    localparam int unsigned ENGINE = slot % NUM_ENGINE;
    localparam int unsigned PHASE = slot / NUM_ENGINE;
    localparam logic [SLOT_W-1:0] SLOT = SLOT_W'(slot);

    slot_state_e              state_q;
    slot_state_e              state_d;
    logic                     running_q;  // state_q is SLOT_RUNNING
    logic                     rate_pending_q;  // rate_req_q differs from rate_mirror_q
    logic                     mode_pending_q;  // mode_req_q differs from mode_mirror_q
    logic                     rate_req_d;
    logic                     mode_req_d;
    logic                     rate_mirror_d;
    logic                     mode_mirror_d;
    logic        [ GEN_W-1:0] generation_q;
    logic                     disable_q;
    logic                     report_q;
    logic                     rate_req_q;
    logic                     mode_req_q;
    logic                     rate_mirror_q;
    logic                     mode_mirror_q;
    logic                     rate_copy_q;
    logic                     mode_copy_q;
    logic                     rate_hw_q;
    logic                     mode_hw_q;
    band_e                    band_q;
    logic        [FLAG_W-1:0] flags_q;
    logic        [FLAG_W-1:0] flags_set;
    logic        [FLAG_W-1:0] flags_clear;

    logic                     engaged;
    logic                     stored;
    // The skipped event only marks the engine's own integration
    // verilator lint_off UNUSEDSIGNAL
    ctx_event_t               events;
    // verilator lint_on UNUSEDSIGNAL
    logic                     double_error;
    logic                     new_fault;
    logic                     delivered;
    logic                     host_hit;
    logic                     arm;
    logic                     rate_done;
    logic                     mode_done;

    // EVENT DECODE
    // Store events count only for a slot the engine may still own, so a fault raised during the
    // hold is not undone by a later started event.
    assign engaged = (state_q == SLOT_ARMED) || (state_q == SLOT_RUNNING);
    assign stored = store_i[ENGINE].valid && (store_i[ENGINE].slot == SLOT) && engaged;
    assign events = store_i[ENGINE].events;
    assign double_error = err_i[ENGINE].valid && err_i[ENGINE].uncorrectable
        && (err_i[ENGINE].phase == PHASE_W'(PHASE));
    assign new_fault = double_error && (state_q != SLOT_FAULTED);
    assign delivered = load_i[ENGINE].valid && (load_i[ENGINE].slot == SLOT);
    assign host_hit = (host_i.slot == SLOT);
    assign arm = host_hit && host_i.arm;
    assign rate_done = stored && (events.rate_applied || events.rate_late);
    assign mode_done = stored && (events.mode_applied || events.mode_late);

    // STATE
    always_comb begin
      state_d = state_q;
      if (stored) begin
        if (events.started) begin
          state_d = SLOT_RUNNING;
        end
        if (events.stopped || events.start_missed) begin
          state_d = SLOT_IDLE;
        end
        if (events.resync_lost) begin
          state_d = SLOT_FAULTED;
        end
      end
      if (arm) begin
        state_d = SLOT_ARMED;
      end
      if (double_error) begin
        state_d = SLOT_FAULTED;
      end
    end

    // STICKY FLAGS
    always_comb begin
      flags_set = '0;
      flags_set[FLAG_START_MISSED] = stored && events.start_missed;
      flags_set[FLAG_RATE_LATE] = stored && events.rate_late;
      flags_set[FLAG_MODE_LATE] = stored && events.mode_late;
      flags_set[FLAG_REFUSED] = host_hit && host_i.refused;
      flags_set[FLAG_FAULT] = new_fault;
      flags_set[FLAG_RESYNC] = stored && events.resync_lost;
      flags_clear = (slot_clear_i.valid && (slot_clear_i.slot == SLOT)) ? slot_clear_i.clear : '0;
    end

    // Next request numbers and mirrors, so that the pending bits leave flops of their own
    always_comb begin
      rate_req_d = rate_req_q ^ (host_hit && host_i.commit_rate);
      mode_req_d = mode_req_q ^ (host_hit && host_i.commit_mode);
      rate_mirror_d = rate_done ? rate_req_q : rate_mirror_q;
      mode_mirror_d = mode_done ? mode_req_q : mode_mirror_q;
      if (arm) begin
        rate_req_d = 1'b0;
        mode_req_d = 1'b0;
        rate_mirror_d = 1'b0;
        mode_mirror_d = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= SLOT_IDLE;
        running_q <= 1'b0;
        rate_pending_q <= 1'b0;
        mode_pending_q <= 1'b0;
        generation_q <= '0;
        disable_q <= 1'b0;
        report_q <= 1'b0;
        rate_req_q <= 1'b0;
        mode_req_q <= 1'b0;
        rate_mirror_q <= 1'b0;
        mode_mirror_q <= 1'b0;
        rate_copy_q <= 1'b0;
        mode_copy_q <= 1'b0;
        rate_hw_q <= 1'b0;
        mode_hw_q <= 1'b0;
        band_q <= BAND_GPS;
        flags_q <= '0;
      end else begin
        state_q <= state_d;
        running_q <= (state_d == SLOT_RUNNING);
        rate_pending_q <= (rate_req_d != rate_mirror_d);
        mode_pending_q <= (mode_req_d != mode_mirror_d);
        flags_q <= (flags_q & ~flags_clear) | flags_set;

        // Disable request lives only while the slot is armed or running
        if ((state_d != SLOT_ARMED) && (state_d != SLOT_RUNNING)) begin
          disable_q <= 1'b0;
        end else if (host_hit && host_i.disable_req && engaged) begin
          disable_q <= 1'b1;
        end

        // A report set in the delivery cycle belongs to a later load
        if (new_fault) begin
          report_q <= 1'b1;
        end else if (delivered) begin
          report_q <= 1'b0;
        end

        // Request numbers, applied mirrors and the round copy
        if (arm) begin
          generation_q <= generation_q + 1'b1;
          rate_req_q <= 1'b0;
          mode_req_q <= 1'b0;
          rate_mirror_q <= 1'b0;
          mode_mirror_q <= 1'b0;
          rate_copy_q <= 1'b0;
          mode_copy_q <= 1'b0;
          rate_hw_q <= host_i.rate_hw;
          mode_hw_q <= host_i.mode_hw;
          band_q <= host_i.band;
        end else begin
          if (host_hit && host_i.commit_rate) begin
            rate_req_q <= !rate_req_q;
          end
          if (host_hit && host_i.commit_mode) begin
            mode_req_q <= !mode_req_q;
          end
          if (rate_done) begin
            rate_mirror_q <= rate_req_q;
          end
          if (mode_done) begin
            mode_mirror_q <= mode_req_q;
          end
          if (copy_i) begin
            rate_copy_q <= rate_req_q;
            mode_copy_q <= mode_req_q;
          end
        end
      end
    end

    // OUTPUTS
    assign life_o[slot].state = state_q;
    assign life_o[slot].load = engaged || report_q;
    assign life_o[slot].disable_req = disable_q;
    assign life_o[slot].fault_report = report_q;
    assign life_o[slot].generation = generation_q;
    assign life_o[slot].rate_copy = rate_copy_q;
    assign life_o[slot].mode_copy = mode_copy_q;
    assign life_o[slot].rate_pending = (rate_req_q != rate_mirror_q);
    assign life_o[slot].mode_pending = (mode_req_q != mode_mirror_q);
    assign life_o[slot].rate_hw = rate_hw_q;
    assign life_o[slot].mode_hw = mode_hw_q;
    assign life_o[slot].band = band_q;

    assign slot_status_o[slot].state = state_q;
    assign slot_status_o[slot].generation = generation_q;
    assign slot_status_o[slot].rate_pending = rate_pending_q;
    assign slot_status_o[slot].mode_pending = mode_pending_q;
    assign slot_status_o[slot].start_missed = flags_q[FLAG_START_MISSED];
    assign slot_status_o[slot].rate_late = flags_q[FLAG_RATE_LATE];
    assign slot_status_o[slot].mode_late = flags_q[FLAG_MODE_LATE];
    assign slot_status_o[slot].refused = flags_q[FLAG_REFUSED];
    assign slot_status_o[slot].fault = flags_q[FLAG_FAULT];
    assign slot_status_o[slot].resync = flags_q[FLAG_RESYNC];

    assign running_o[slot] = running_q;
    assign fault_o[slot] = new_fault;
    assign rate_late_o[slot] = stored && events.rate_late;
    assign mode_late_o[slot] = stored && events.mode_late;
    assign stop_o[slot] = stored && (events.start_missed || events.resync_lost);

    // ASSERTIONS
    `LMK_ASSERT(a_running_reg, running_q == (state_q == SLOT_RUNNING), clk_i, rst_ni)
    `LMK_ASSERT(a_pending_reg, {rate_pending_q, mode_pending_q} == {rate_req_q != rate_mirror_q,
                mode_req_q != mode_mirror_q}, clk_i, rst_ni)
    `LMK_ASSERT(a_rate_done_pending, rate_done |-> (rate_req_q != rate_mirror_q), clk_i, rst_ni)
    `LMK_ASSERT(a_mode_done_pending, mode_done |-> (mode_req_q != mode_mirror_q), clk_i, rst_ni)
    `LMK_ASSERT(a_arm_from_rest,
                arm |-> ((state_q == SLOT_IDLE) || ((state_q == SLOT_FAULTED) && !report_q)), clk_i,
                rst_ni)
    `LMK_ASSERT(a_commit_engaged,
                (host_hit && (host_i.commit_rate || host_i.commit_mode)) |-> engaged, clk_i, rst_ni)
    `LMK_ASSERT(a_rate_commit_free,
                (host_hit && host_i.commit_rate) |-> ((rate_req_q == rate_mirror_q)
                && (rate_hw_q == host_i.hardware)),
                clk_i, rst_ni)
    `LMK_ASSERT(a_mode_commit_free,
                (host_hit && host_i.commit_mode) |-> ((mode_req_q == mode_mirror_q)
                && (mode_hw_q == host_i.hardware)),
                clk_i, rst_ni)
    `LMK_ASSERT(a_store_loaded,
                (store_i[ENGINE].valid && (store_i[ENGINE].slot == SLOT)) |-> !$isunknown(
                    store_i[ENGINE].events
                ),
                clk_i, rst_ni)
    `LMK_PROVE(p_report_faulted, !report_q || (state_q == SLOT_FAULTED), clk_i, rst_ni)
    `LMK_ASSERT(a_report_faulted, report_q |-> (state_q == SLOT_FAULTED), clk_i, rst_ni)
  end

endmodule
