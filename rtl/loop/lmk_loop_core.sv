// Fixed-schedule processing of one dump: discriminators, filters, lock detectors and the commit.
module lmk_loop_core
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_loop_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input loop_cfg_t cfg_i,

    // Queue
    input  logic        queue_empty_i,
    output logic        queue_pop_o,
    input  loop_entry_t queue_entry_i,

    // Clone event
    input clone_event_t clone_i,

    // Aiding record as the dump or clone read it, and the clone's copy
    input  aid_record_t record_i,
    input  logic        aid_enable_i,
    input  logic        aid_valid_i,
    input  aid_cfg_t    aid_cfg_i,
    output logic        record_copy_o,  // the clone writes its target
    output logic        clearing_o,

    // State RAM port, shared with the window registers
    output logic                     ram_req_o,
    output logic                     ram_we_o,
    output logic        [SLOT_W-1:0] ram_addr_o,
    output loop_state_t              ram_wdata_o,
    input  loop_state_t              ram_rdata_i,
    output logic                     init_done_o,
    output logic                     host_ready_o, // the port is free for the window next cycle

    // Commit
    output rate_commit_t              commit_o,
    input  logic                      commit_ready_i,
    input  commit_rsp_t               commit_rsp_i,
    output logic                      refused_o,       // pulse with the slot of the refused commit
    output logic         [SLOT_W-1:0] refused_slot_o,

    // Lock loss and stale aiding
    output logic              lock_lost_o,
    output logic [SLOT_W-1:0] lock_lost_slot_o,
    output logic              aid_stale_o
);

  `include "lmk_assert.svh"

  localparam int unsigned LAST_CYCLE = 72;
  localparam int unsigned TAP_P = 1;

  typedef enum logic [1:0] {
    JOB_CLEAR = 2'd0,
    JOB_IDLE  = 2'd1,
    JOB_DUMP  = 2'd2,
    JOB_CLONE = 2'd3
  } job_e;

  job_e                           job_q;
  logic         [JOB_CYCLE_W-1:0] cycle_q;
  logic         [     SLOT_W-1:0] clear_slot_q;
  clone_event_t [CLONE_DEPTH-1:0] clone_q;  // entry 0 is served first
  logic                           clone_pending;
  logic         [     SLOT_W-1:0] clone_source;
  logic         [     SLOT_W-1:0] clone_target;
  logic         [      GEN_W-1:0] clone_generation;
  logic signed  [           31:0] clone_offset;
  loop_stage_e                    source_stage_q;
  band_e                          source_band_q;
  logic signed  [    INTEG_W-1:0] source_freq_q;
  logic signed  [    INTEG_W-1:0] source_accel_q;
  logic signed  [     FRAC_W-1:0] source_aid_last_q;
  logic                           source_aid_applied_q;
  logic                           stall;
  logic                           finish;

  function automatic logic at(input logic [JOB_CYCLE_W-1:0] cycle, input int unsigned value);
    return at_cycle(cycle, value);
  endfunction

  logic dump_job;

  assign dump_job = job_q == JOB_DUMP;

  // JOB CONTROL
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q        <= JOB_CLEAR;
      cycle_q      <= '0;
      clear_slot_q <= '0;
      init_done_q  <= 1'b0;
    end else begin
      unique case (job_q)
        JOB_CLEAR: begin
          clear_slot_q <= clear_slot_q + 1'b1;
          if (clear_slot_q == SLOT_W'(NUM_SLOT - 1)) begin
            job_q       <= JOB_IDLE;
            init_done_q <= 1'b1;
          end
        end
        JOB_IDLE: begin
          cycle_q <= '0;
          if (clone_pending) begin
            job_q <= JOB_CLONE;
          end else if (!queue_empty_i) begin
            job_q   <= JOB_DUMP;
            cycle_q <= JOB_CYCLE_W'(1);
          end
        end
        JOB_DUMP: begin
          if (finish) begin
            job_q <= JOB_IDLE;
          end else if (!stall) begin
            cycle_q <= cycle_q + 1'b1;
          end
        end
        default: begin
          cycle_q <= cycle_q + 1'b1;
          if (at(cycle_q, 2)) begin
            job_q <= JOB_IDLE;
          end
        end
      endcase
    end
  end

  // The pop is cycle 0 of a dump job, taken in the idle cycle that starts it.
  assign queue_pop_o = (job_q == JOB_IDLE) && !clone_pending && !queue_empty_i;
  assign init_done_o = init_done_q;
  assign clearing_o  = job_q == JOB_CLEAR;

  // CLONE EVENTS
  // Two entries, served in order of arrival. The scheduler runs one clone at a time, and each
  // needs a store capture and nine sequencer accesses, so a third event finds an entry free.
  logic clone_done;

  assign clone_done = (job_q == JOB_CLONE) && at(cycle_q, 2);
  assign record_copy_o = clone_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clone_q <= '0;
    end else begin
      if (clone_done) begin
        clone_q[0] <= clone_q[1];
        clone_q[1] <= '0;
        if (clone_i.valid) begin
          if (clone_q[1].valid) begin
            clone_q[1] <= clone_i;
          end else begin
            clone_q[0] <= clone_i;
          end
        end
      end else if (clone_i.valid) begin
        if (!clone_q[0].valid) begin
          clone_q[0] <= clone_i;
        end else if (!clone_q[1].valid) begin
          clone_q[1] <= clone_i;
        end
      end
    end
  end

  assign clone_pending    = clone_q[0].valid;
  assign clone_source     = clone_q[0].source;
  assign clone_target     = clone_q[0].target;
  assign clone_generation = clone_q[0].generation;
  assign clone_offset     = clone_q[0].freq_offset;

  always_ff @(posedge clk_i) begin
    if ((job_q == JOB_CLONE) && at(cycle_q, 1)) begin
      source_stage_q <= ram_rdata_i.stage;
      source_band_q <= ram_rdata_i.band;
      source_freq_q <= ram_rdata_i.freq;
      source_accel_q <= ram_rdata_i.accel;
      source_aid_last_q <= ram_rdata_i.aid_last;
      source_aid_applied_q <= ram_rdata_i.aid_applied;
    end
  end

  loop_state_t clone_state;

  always_comb begin
    logic signed [INTEG_W+1:0] offset;
    logic signed [INTEG_W+1:0] sum;
    offset = (INTEG_W + 2)'(clone_offset) <<< (16 + int'(source_band_q));
    sum = (INTEG_W + 2)'(source_freq_q) + offset;
    clone_state = '0;
    clone_state.generation = clone_generation;
    clone_state.band = source_band_q;
    clone_state.aid_last = source_aid_last_q;
    clone_state.aid_applied = source_aid_applied_q;
    if (source_stage_q != STAGE_EMPTY) begin
      clone_state.stage = STAGE_CLONED;
      clone_state.freq  = saturate_integ(sum);
      clone_state.accel = source_accel_q;
    end
  end


  // DUMP AND STATE
  loop_entry_t   entry_q;
  loop_state_t   state_q;
  loop_profile_t profile;

  always_ff @(posedge clk_i) begin
    if (dump_job && at(cycle_q, 1)) begin
      entry_q <= queue_entry_i;
    end
    if (dump_job && at(cycle_q, 2)) begin
      state_q <= ram_rdata_i;
    end
  end

  assign profile = cfg_i.profile[entry_q.profile];

  // CLASSIFICATION
  logic accept_q;
  logic init_q;
  logic from_clone_q;
  logic run_filters_q;  // the PLL and FLL terms apply
  logic coast_q;  // F and A update
  logic dll_q;  // W and RC update
  logic seed_q;  // the slot is not in TRACK, so the dump has no pair
  logic [LEN_W-1:0] length_q;  // n, actual length of the integration
  logic ambiguity_q;
  logic measure_q;  // a DUMP without the invalid flag that updates the slot
  logic commit_need_q;

  always_ff @(posedge clk_i) begin
    if (dump_job && at(cycle_q, 3)) begin
      logic [      GEN_W-1:0] age;
      logic                   empty;
      logic                   init;
      logic                   track;
      logic [EPOCH_LOW_W-1:0] elapsed;
      logic [      LEN_W-1:0] length;
      age     = entry_q.generation - state_q.generation;
      empty   = state_q.stage == STAGE_EMPTY;
      init    = empty || (age != '0) || (state_q.stage == STAGE_CLONED);
      track   = !init && (state_q.stage == STAGE_TRACK);
      elapsed = EPOCH_LOW_W'(entry_q.epoch) - state_q.epoch_low;
      length  = entry_q.int_len;
      if ((entry_q.kind == ENTRY_SHORT) && !init && (elapsed != '0)
          && (LEN_W'(elapsed) < entry_q.int_len)) begin
        length = LEN_W'(elapsed);
      end
      accept_q <= empty || !age[GEN_W-1];
      init_q <= init;
      from_clone_q <= !empty && (age == '0) && (state_q.stage == STAGE_CLONED);
      run_filters_q <= track && entry_q.rate_hw && (entry_q.kind == ENTRY_DUMP);
      coast_q <= !init && entry_q.rate_hw;
      dll_q <= !init && entry_q.rate_hw && (entry_q.kind == ENTRY_DUMP);
      seed_q <= !track;
      length_q <= length;
      ambiguity_q <= track && profile.ambiguity && (length >= LEN_W'(4));
      measure_q <= (entry_q.kind == ENTRY_DUMP) || (entry_q.kind == ENTRY_SHORT);
      commit_need_q <= (entry_q.kind == ENTRY_DUMP) && entry_q.rate_hw;
    end
  end

  // FRONT END
  logic signed [        2:0][NORM_W-1:0] norm_i;
  logic signed [        2:0][NORM_W-1:0] norm_q;
  logic        [SHIFT_W-1:0]             prompt_shift;
  logic                                  pair_zero;

  lmk_loop_front u_front (
      .clk_i          (clk_i),
      .sums_i         (widen(entry_q.total)),
      .part_i         (widen(entry_q.partial)),
      .partial_valid_i(entry_q.partial_valid),
      .norm_i_o       (norm_i),
      .norm_q_o       (norm_q),
      .prompt_shift_o (prompt_shift),
      .pair_zero_o    (pair_zero)
  );

  // SHARED MULTIPLIER PRODUCT
  logic signed [     PROD_W-1:0] product;

  // PIPELINE REGISTERS
  logic signed [    ANGLE_W-1:0] angle_q;
  logic signed [      AMB_W-1:0] amb_q;
  logic signed [ PLL_DISC_W-1:0] pll_disc_q;
  logic signed [ FLL_DISC_W-1:0] fll_disc_q;
  logic signed [ DLL_DISC_W-1:0] dll_disc_q;

  // LOCK AND FILTER RESULTS
  logic        [    POWER_W-1:0] power_diff_avg;
  logic signed [      MUL_W-1:0] change_i;
  logic signed [      MUL_W-1:0] change_q;
  logic signed [      MUL_W-1:0] mag_change;
  logic        [    POWER_W-1:0] power_corr_avg;
  logic        [    POWER_W-1:0] amp_prod_avg;
  logic        [    POWER_W-1:0] amp_var_avg;
  logic                          high_snr;
  logic        [PHASE_AVG_W-1:0] phase_avg;
  logic signed [POWER_AVG_W-1:0] power_avg;
  logic signed [        LOG_W:0] power_ratio;
  logic                          phase_lock;
  logic                          power_lock;
  logic signed [        LOG_W:0] log_ratio;
  logic        [      CN0_W-1:0] cn0;
  logic        [    TIMER_W-1:0] timer;
  logic                          lost;
  logic                          lost_event;
  logic                          pulled;
  logic signed [     STEP_W-1:0] step_q;
  logic signed [    INTEG_W-1:0] freq_out;
  logic signed [    INTEG_W-1:0] accel_out;
  logic signed [     FRAC_W-1:0] carr_out;
  logic signed [       FRAC_W:0] delta;
  logic        [     FRAC_W-1:0] code_out;
  logic        [CODE_FRAC_W-1:0] code_frac;
  logic        [  SAMPLES_W-1:0] samples;
  logic signed [     STEP_W-1:0] code_step;
  logic        [ CODE_REM_W-1:0] code_rem;
  logic signed [ CODE_INT_W-1:0] code_int;
  logic        [AVG_COUNT_W-1:0] avg_count;

  // AIDING
  logic signed [      MUL_W-1:0] aid_age;
  logic signed [      MUL_W-1:0] aid_scaled_age;
  logic signed [      MUL_W-1:0] aid_rate;
  logic                          fresh;
  logic signed [     FRAC_W-1:0] aid;
  logic signed [    INTEG_W-1:0] freq_aided;
  logic                          stale;

  lmk_loop_aid u_aid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (dump_job),
      .cycle_i      (cycle_q),
      .product_i    (product),
      .sample_time_i(entry_q.sample_time),
      .next_len_i   (entry_q.next_len),
      .band_i       (entry_q.band),
      .carr_rate_i  (entry_q.carr_rate),
      .aid_dump_i   (commit_need_q),
      .init_i       (init_q),
      .from_clone_i (from_clone_q),
      .enable_i     (aid_enable_i),
      .valid_i      (aid_valid_i),
      .record_i     (record_i),
      .max_age_i    (aid_cfg_i.max_age),
      .freq_i       (state_q.freq),
      .aid_last_i   (state_q.aid_last),
      .aid_applied_i(state_q.aid_applied),
      .age_o        (aid_age),
      .scaled_age_o (aid_scaled_age),
      .rate_o       (aid_rate),
      .fresh_o      (fresh),
      .aid_o        (aid),
      .freq_o       (freq_aided)
  );

  // An initializing dump other than a clone's first starts with AF clear.
  assign stale = aid_enable_i && !fresh
               && ((state_q.aid_applied && !(init_q && !from_clone_q)) || state_q.aid_stale);

  // DISCRIMINATORS AND OPERANDS
  logic signed [  MUL_W-1:0] dot_q;
  logic        [MAG_P_W-1:0] mag_q;

  lmk_loop_disc u_disc (
      .clk_i           (clk_i),
      .active_i        (dump_job),
      .cycle_i         (cycle_q),
      .pll_k_i         (profile.pll_k),
      .fll_k_i         (profile.fll_k),
      .dll_k_i         (profile.dll_k),
      .band_i          (entry_q.band),
      .fdma_i          (entry_q.fdma),
      .prev_i_i        (state_q.prev_i),
      .prev_q_i        (state_q.prev_q),
      .norm_i_i        (norm_i),
      .norm_q_i        (norm_q),
      .rst_ni          (rst_ni),
      .product_o       (product),
      .prev_angle_i    (state_q.prev_angle),
      .amb_i           (state_q.amb),
      .step_before_i   (state_q.step_before),
      .fll_disc_last_i (state_q.fll_disc),
      .pulled_i        (state_q.pulled),
      .ambiguity_i     (ambiguity_q),
      .length_i        (length_q),
      .pair_zero_i     (pair_zero),
      .delta_i         (delta),
      .log_ratio_i     (log_ratio),
      .code_frac_i     (code_frac),
      .samples_i       (samples),
      .change_i_i      (change_i),
      .change_q_i      (change_q),
      .mag_change_i    (mag_change),
      .mag_last_i      (state_q.mag_last),
      .power_ratio_i   (power_ratio),
      .aid_age_i       (aid_age),
      .aid_scaled_age_i(aid_scaled_age),
      .aid_rate_i      (aid_rate),
      .dot_o           (dot_q),
      .angle_o         (angle_q),
      .mag_o           (mag_q),
      .amb_o           (amb_q),
      .pll_disc_o      (pll_disc_q),
      .fll_disc_o      (fll_disc_q),
      .dll_disc_o      (dll_disc_q)
  );

  // LOCK DETECTORS AND C/N0
  lmk_loop_lock u_lock (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (dump_job),
      .cycle_i         (cycle_q),
      .product_i       (product),
      .dot_i           (dot_q),
      .prompt_i_i      (norm_i[TAP_P]),
      .prompt_q_i      (norm_q[TAP_P]),
      .prev_i_i        (state_q.prev_i),
      .prev_q_i        (state_q.prev_q),
      .prompt_shift_i  (prompt_shift),
      .shift_last_i    (state_q.shift_last),
      .angle_i         (angle_q),
      .mag_i           (mag_q),
      .mag_last_i      (state_q.mag_last),
      .init_i          (init_q),
      .seed_i          (seed_q),
      .int_len_i       (length_q),
      .len_last_i      (state_q.len_last),
      .power_diff_i    (state_q.power_diff),
      .power_corr_i    (state_q.power_corr),
      .amp_prod_i      (state_q.amp_prod),
      .amp_var_i       (state_q.amp_var),
      .high_snr_i      (state_q.high_snr),
      .avg_count_i     (state_q.avg_count),
      .phase_avg_i     (state_q.phase_avg),
      .power_avg_i     (state_q.power_avg),
      .cn0_i           (state_q.cn0),
      .timer_i         (state_q.timer),
      .lost_i          (state_q.lost),
      .pulled_i        (state_q.pulled),
      .locked_i        (state_q.phase_lock && state_q.power_lock),
      .lock_threshold_i(profile.lock_threshold),
      .loss_time_i     (profile.loss_time),
      .log_ratio_o     (log_ratio),
      .power_ratio_o   (power_ratio),
      .change_i_o      (change_i),
      .change_q_o      (change_q),
      .mag_change_o    (mag_change),
      .power_diff_o    (power_diff_avg),
      .power_corr_o    (power_corr_avg),
      .amp_prod_o      (amp_prod_avg),
      .amp_var_o       (amp_var_avg),
      .high_snr_o      (high_snr),
      .avg_count_o     (avg_count),
      .phase_avg_o     (phase_avg),
      .power_avg_o     (power_avg),
      .phase_lock_o    (phase_lock),
      .power_lock_o    (power_lock),
      .cn0_o           (cn0),
      .timer_o         (timer),
      .lost_o          (lost),
      .lost_event_o    (lost_event),
      .pulled_o        (pulled)
  );

  // FILTERS
  // At 1 ms the FLL hands the carrier to the PLL for good once the slot has locked, because its
  // noise there is far above the PLL's and the phase-lock flag flickers at 35 dB-Hz.
  logic fll_on;

  assign fll_on = profile.fll && !((length_q == LEN_W'(1)) && state_q.pulled);

  lmk_loop_filter u_filter (
      .clk_i        (clk_i),
      .active_i     (dump_job),
      .cycle_i      (cycle_q),
      .product_i    (product),
      .third_order_i(profile.pll_order == 2'd3),
      .fll_i        (fll_on),
      .init_i       (init_q),
      .from_clone_i (from_clone_q),
      .run_i        (run_filters_q),
      .coast_i      (coast_q),
      .dll_i        (dll_q),
      .band_i       (entry_q.band),
      .length_i     (length_q),
      .next_len_i   (entry_q.next_len),
      .carr_rate_i  (entry_q.carr_rate),
      .code_rate_i  (entry_q.code_rate),
      .freq_i       (freq_aided),
      .aid_i        (aid),
      .accel_i      (state_q.accel),
      .carr_ref_i   (state_q.carr_ref),
      .code_ref_i   (state_q.code_ref),
      .code_rem_i   (state_q.code_rem),
      .code_int_i   (state_q.code_int),
      .step_o       (step_q),
      .freq_o       (freq_out),
      .accel_o      (accel_out),
      .carr_rate_o  (carr_out),
      .delta_o      (delta),
      .code_rate_o  (code_out),
      .code_frac_o  (code_frac),
      .samples_o    (samples),
      .code_step_o  (code_step),
      .code_rem_o   (code_rem),
      .code_int_o   (code_int)
  );

  // NEXT STATE
  logic signed [STEP_W-1:0] step_commit;
  loop_state_t              next_state;
  logic                     write_state;

  always_comb begin
    if (!commit_need_q) begin
      step_commit = '0;
    end else if (init_q) begin
      step_commit = STEP_W'(angle_q >>> 4);
    end else if (run_filters_q) begin
      step_commit = step_q;
    end else begin
      step_commit = '0;
    end
  end

  always_comb begin
    next_state  = state_q;
    write_state = accept_q;
    if (entry_q.kind == ENTRY_STATUS) begin
      next_state = '0;
      next_state.generation = entry_q.generation;
    end else if (entry_q.kind == ENTRY_INVALID) begin
      write_state = accept_q && !init_q;
      next_state.stage = STAGE_PRIME;
      next_state.epoch_low = EPOCH_LOW_W'(entry_q.epoch);
    end else begin
      next_state.stage = init_q ? STAGE_PRIME : STAGE_TRACK;
      next_state.generation = entry_q.generation;
      next_state.band = entry_q.band;
      next_state.freq = freq_out;
      next_state.accel = accel_out;
      next_state.code_ref = init_q ? entry_q.code_rate : state_q.code_ref;
      next_state.carr_ref = init_q ? entry_q.carr_rate : state_q.carr_ref;
      next_state.prev_i = norm_i[TAP_P];
      next_state.prev_q = norm_q[TAP_P];
      next_state.prev_angle = angle_q;
      next_state.amb = init_q ? '0 : amb_q;
      next_state.step_last = step_commit;
      next_state.step_before = init_q ? '0 : state_q.step_last;
      next_state.power_diff = power_diff_avg;
      next_state.power_corr = power_corr_avg;
      next_state.amp_prod = amp_prod_avg;
      next_state.amp_var = amp_var_avg;
      next_state.high_snr = high_snr;
      next_state.mag_last = mag_q;
      next_state.phase_avg = phase_avg;
      next_state.power_avg = power_avg;
      next_state.shift_last = prompt_shift;
      // The PRIME dump leaves no pair for the first dump with the carrier step applied
      next_state.len_last = seed_q ? '0 : length_q;
      next_state.avg_count = avg_count;
      next_state.epoch_low = EPOCH_LOW_W'(entry_q.epoch);
      next_state.code_rem = code_rem;
      next_state.code_int = code_int;
      next_state.phase_lock = init_q ? 1'b0 : phase_lock;
      next_state.power_lock = init_q ? 1'b0 : power_lock;
      next_state.lost = init_q ? 1'b0 : lost;
      next_state.pulled = init_q ? 1'b0 : pulled;
      next_state.timer = init_q ? '0 : timer;
      next_state.cn0 = cn0;
      next_state.pll_disc = init_q ? PLL_DISC_W'(angle_q) : pll_disc_q;
      next_state.fll_disc = init_q ? '0 : fll_disc_q;
      next_state.dll_disc = dll_disc_q;
      if (commit_need_q) begin
        next_state.aid_last = aid;
        next_state.aid_applied = fresh;
        next_state.aid_stale = stale;
      end else if (init_q && !from_clone_q) begin
        next_state.aid_last = '0;
        next_state.aid_applied = 1'b0;
      end
    end
  end

  // COMMIT
  rate_commit_t              commit_q;
  logic                      waiting_q;
  logic         [SLOT_W-1:0] commit_slot_q;
  logic                      last;
  logic                      offer;

  assign last   = dump_job && at(cycle_q, LAST_CYCLE);
  assign stall  = last && accept_q && commit_need_q && (commit_q.valid || waiting_q);
  assign finish = last && !stall;
  assign offer  = finish && accept_q && commit_need_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q      <= '0;
      waiting_q     <= 1'b0;
      commit_slot_q <= '0;
    end else begin
      if (offer) begin
        commit_q.valid            <= 1'b1;
        commit_q.slot             <= entry_q.slot;
        commit_q.generation       <= entry_q.generation;
        commit_q.rate_a.carr_rate <= carr_out;
        commit_q.rate_a.code_rate <= code_out;
        commit_q.rate_b.target    <= entry_q.epoch + EPOCH_W'(entry_q.next_len);
        commit_q.rate_b.carr_step <= step_commit;
        commit_q.rate_b.code_step <= code_step;
        commit_slot_q             <= entry_q.slot;
      end else if (commit_q.valid && commit_ready_i) begin
        commit_q.valid <= 1'b0;
      end
      if (commit_q.valid && commit_ready_i && !commit_rsp_i.valid) begin
        waiting_q <= 1'b1;
      end else if (commit_rsp_i.valid) begin
        waiting_q <= 1'b0;
      end
    end
  end

  assign commit_o = commit_q;
  assign refused_o = commit_rsp_i.valid && commit_rsp_i.refused;
  assign refused_slot_o = commit_slot_q;
  assign lock_lost_o = finish && accept_q && write_state && measure_q && !init_q && lost_event;
  assign lock_lost_slot_o = entry_q.slot;
  assign aid_stale_o = finish && accept_q && write_state && commit_need_q && stale
                     && !state_q.aid_stale;


  // WINDOW ACCESS
  // The ready for the slot window is registered, so it is low in every cycle in which the core may
  // take the state port: the read of a dump or clone, the write of a clone and a dump's last cycle,
  // which a dump that waits for a commit response holds.
  logic host_ready_q;
  logic port_next;

  always_comb begin
    port_next = 1'b0;
    unique case (job_q)
      JOB_CLEAR: port_next = clear_slot_q != SLOT_W'(NUM_SLOT - 1);
      JOB_IDLE:  port_next = clone_pending || !queue_empty_i;
      JOB_DUMP:  port_next = at(cycle_q, LAST_CYCLE - 1) || stall;
      default:   port_next = at(cycle_q, 1);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_ready_q <= 1'b0;
    end else begin
      host_ready_q <= !port_next;
    end
  end

  assign host_ready_o = host_ready_q;

  // STATE RAM PORT
  always_comb begin
    ram_req_o = 1'b0;
    ram_we_o = 1'b0;
    ram_addr_o = '0;
    ram_wdata_o = '0;
    unique case (job_q)
      JOB_CLEAR: begin
        ram_req_o  = 1'b1;
        ram_we_o   = 1'b1;
        ram_addr_o = clear_slot_q;
      end
      JOB_DUMP: begin
        if (at(cycle_q, 1)) begin
          ram_req_o  = 1'b1;
          ram_addr_o = queue_entry_i.slot;
        end else if (finish && write_state) begin
          ram_req_o = 1'b1;
          ram_we_o = 1'b1;
          ram_addr_o = entry_q.slot;
          ram_wdata_o = next_state;
        end
      end
      JOB_CLONE: begin
        if (at(cycle_q, 0)) begin
          ram_req_o  = 1'b1;
          ram_addr_o = clone_source;
        end else if (at(cycle_q, 2)) begin
          ram_req_o = 1'b1;
          ram_we_o = 1'b1;
          ram_addr_o = clone_target;
          ram_wdata_o = clone_state;
        end
      end
      default: ;
    endcase
  end

  // ASSERTIONS
  logic [8:0] job_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cycles_q <= '0;
    end else if (!dump_job) begin
      job_cycles_q <= '0;
    end else if (job_cycles_q != '1) begin
      job_cycles_q <= job_cycles_q + 1'b1;
    end
  end

  `LMK_ASSERT_HANDSHAKE(CommitHandshake, commit_o.valid, commit_ready_i, commit_o, clk_i, rst_ni)
  `LMK_ASSERT(CommitOneOutstanding, offer |-> !commit_q.valid && !waiting_q, clk_i, rst_ni)
  `LMK_ASSERT(ResponseExpected,
              commit_rsp_i.valid |-> waiting_q || (commit_q.valid && commit_ready_i), clk_i, rst_ni)
  `LMK_ASSERT(DumpWithinBudget, job_cycles_q < 9'(LOOP_BUDGET), clk_i, rst_ni)
  `LMK_ASSERT(CloneNotOverrun, clone_i.valid |-> !clone_q[CLONE_DEPTH-1].valid || clone_done,
              clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(CommitValidKnown, commit_o.valid, clk_i, rst_ni)
  `LMK_ASSERT(HostReadyPortFree, host_ready_q |-> !ram_req_o, clk_i, rst_ni)

endmodule
