module tb_dfe;
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import dfe_tb_pkg::*;

  localparam int unsigned CYCLES = 24000;
  localparam int unsigned ERROR_CYCLE = 3001;
  localparam int unsigned BURST_START = 8000;
  localparam int unsigned BURST_END = 8200;
  localparam int MIN_BLOCKS = 20;
  localparam int MIN_PAIRS = MIN_BLOCKS * PAIRS_PER_BLOCK;
  localparam int MIN_WINDOWS = 10;
  localparam int unsigned DISABLE_START = 14000;
  localparam int unsigned DISABLE_END = 16000;
  localparam int unsigned DISABLED_ERROR_CYCLE = 15001;
  localparam int MIN_BOUNDARY = 2;  // windows on each dead-band edge

  logic                      clk;
  logic                      rst_n;
  logic                      strobe;
  logic                      valid;
  logic                      enable;
  fe_sample_t                sample;
  dfe_cfg_t                  cfg;
  logic                      error_clear;
  dfe_status_t               status;
  logic        [ GAIN_W-1:0] gain;
  sched_time_t               time_now;
  round_ahead_t              round_ahead;
  ring_bus_t                 gps_bus;
  ring_bus_t                 glo_bus;
  logic                      gps_done;
  logic                      glo_done;
  logic        [BLOCK_W-1:0] gps_newest;
  logic        [BLOCK_W-1:0] glo_newest;

  lmk_dfe dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .strobe_i            (strobe),
      .valid_i             (valid),
      .enable_i            (enable),
      .sample_i            (sample),
      .cfg_i               (cfg),
      .strobe_error_clear_i(error_clear),
      .status_o            (status),
      .gain_o              (gain),
      .time_i              (time_now),
      .round_ahead_i       (round_ahead),
      .gps_bus_o           (gps_bus),
      .glo_bus_o           (glo_bus),
      .gps_done_o          (gps_done),
      .glo_done_o          (glo_done),
      .gps_newest_o        (gps_newest),
      .glo_newest_o        (glo_newest)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dfe_model model;
  int cycle;
  int errors;
  int offset_i;
  int offset_q;
  int spread;
  bit irregular;

  function automatic logic signed [FE_W-1:0] draw(int offset);
    int value;
    value = offset;
    for (int n = 0; n < spread; n++) begin
      value += $signed($urandom_range(4)) - 2;
    end
    if (value > 7) value = 7;
    if (value < -8) value = -8;
    return FE_W'(value);
  endfunction

  // SCHEDULER STAND-IN
  // Rounds start on the cycle after glo_done, or right after a running round if one is pending.
  logic        pending;
  logic        in_round;
  int unsigned round_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      in_round    <= 1'b0;
      round_cycle <= 0;
      time_now    <= '0;
    end else begin
      automatic logic start;
      automatic logic ends;
      ends  = in_round && (round_cycle == ROUND_CYCLES - 1);
      start = (glo_done || pending) && (!in_round || ends);
      pending <= (glo_done || pending) && !start;
      time_now.round_start <= start;
      if (start) begin
        in_round    <= 1'b1;
        round_cycle <= 0;
        time_now.running <= 1'b1;
      end else begin
        round_cycle <= (round_cycle + 1) % ROUND_CYCLES;
        if (ends) begin
          in_round <= 1'b0;
        end
      end
      time_now.phase <= PHASE_W'((start ? 0 : (round_cycle + 1) % ROUND_CYCLES) / PHASE_CYCLES);
      time_now.cycle <= CYCLE_W'((start ? 0 : (round_cycle + 1) % ROUND_CYCLES) % PHASE_CYCLES);
    end
  end

  // Whether a round starts in the next cycle, on a done pulse or in any case, as the scheduler
  // tells the rings a cycle ahead
  always_comb begin
    automatic logic ends;
    ends = in_round && (round_cycle == ROUND_CYCLES - 1);
    round_ahead.open = !in_round || ends;
    round_ahead.due = pending && (!in_round || ends);
    round_ahead.step = rst_n;
  end

  // STIMULUS
  // Irregular runs drop one strobe in eight and hold the strobe high for a burst.
  always @(posedge clk) begin
    automatic logic next_strobe;
    if (rst_n) begin
      cycle <= cycle + 1;
      next_strobe = (cycle % 2 == 1);
      if (irregular) begin
        if (cycle >= BURST_START && cycle < BURST_END) begin
          next_strobe = 1'b1;
        end else if ($urandom_range(7) == 0) begin
          next_strobe = 1'b0;
        end
      end
      strobe <= next_strobe;
      sample.i <= draw(offset_i);
      sample.q <= draw(offset_q);
      valid <= next_strobe ^ ((cycle + 1 == ERROR_CYCLE) || (cycle + 1 == DISABLED_ERROR_CYCLE));
      error_clear <= (cycle + 1 == ERROR_CYCLE + 5);
      enable <= !((cycle + 1 >= DISABLE_START) && (cycle + 1 < DISABLE_END));
    end
  end

  // AGC DEAD-BAND EDGES
  // At the last strobe of a window the model knows the top-bin count c3, so the target is moved
  // to put c3 exactly on an edge of the dead band before the comparison reads it in the next
  // cycle. The two edges take turns, and on both the gain must stay where it is.
  int window_seen;
  int upper_hits;
  int lower_hits;
  int edge_window[$];
  int edge_gain[$];

  always @(negedge clk) begin
    if (rst_n && !cfg.agc_manual && model.window_queue.size() > window_seen) begin
      automatic int top = model.window_queue[$].counts[TOP_BIN];
      automatic int side = (upper_hits <= lower_hits) ? 0 : 1;
      window_seen = model.window_queue.size();
      if (side == 0 && top >= int'(cfg.agc_deadband)) begin
        cfg.agc_target <= HIST_W'(top - int'(cfg.agc_deadband));
        edge_window.push_back(model.window_queue[$].cycle);
        edge_gain.push_back(model.gain);
        upper_hits++;
      end else begin
        cfg.agc_target <= HIST_W'(top + int'(cfg.agc_deadband));
        edge_window.push_back(model.window_queue[$].cycle);
        edge_gain.push_back(model.gain);
        lower_hits++;
      end
    end
    if (model.window_queue.size() < window_seen) window_seen = model.window_queue.size();

    // The gain appears one cycle after the histogram, so compare it then
    if (rst_n && edge_window.size() > 0 && cycle == edge_window[0] + 1) begin
      automatic int want = edge_gain[0];
      if (want < int'(cfg.gain_min)) want = int'(cfg.gain_min);
      if (want > int'(cfg.gain_max)) want = int'(cfg.gain_max);
      if (int'(gain) != want) begin
        $error("gain %0d after a window on the dead-band edge, expected %0d", gain, want);
        errors++;
      end
      void'(edge_window.pop_front());
      void'(edge_gain.pop_front());
    end
  end

  // CHECKS
  // Outputs are sampled at the falling edge, half a cycle after the registers changed.
  always @(negedge clk) begin
    if (rst_n) begin
      if (strobe) model.add_input(cycle, sample, cfg);
      model.check_done(cycle, GPS, gps_done, gps_newest);
      model.check_done(cycle, GLO, glo_done, glo_newest);
      model.check_bus(cycle, GPS, time_now, gps_bus);
      model.check_bus(cycle, GLO, time_now, glo_bus);
      model.check_agc(cycle, status, gain, cfg);

      // Strobe error: set the cycle after the mismatch, held, cleared after the clear cycle.
      if (cycle == ERROR_CYCLE && status.strobe_error) begin
        $error("strobe error set early");
        errors++;
      end
      if (cycle > ERROR_CYCLE && cycle <= ERROR_CYCLE + 5 && !status.strobe_error) begin
        $error("strobe error not set at cycle %0d", cycle);
        errors++;
      end
      if (cycle > ERROR_CYCLE + 5 && status.strobe_error) begin
        $error("strobe error not cleared at cycle %0d", cycle);
        errors++;
      end
    end
  end

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    strobe = 1'b0;
    valid = 1'b0;
    enable = 1'b1;
    error_clear = 1'b0;
    window_seen = 0;
    upper_hits = 0;
    lower_hits = 0;
    sample = '0;
    offset_i = $signed($urandom_range(4)) - 2;
    offset_q = $signed($urandom_range(4)) - 2;
    spread = 1 + $urandom_range(3);
    irregular = 1'($urandom_range(1));
    cfg = '0;
    cfg.dc_shift = 4'($urandom_range(6));
    cfg.gps_fcw = $urandom();
    cfg.glo_fcw = $urandom();
    cfg.gps_shift = 4'(10 + $urandom_range(4));
    cfg.glo_shift = 4'(10 + $urandom_range(4));
    cfg.agc_manual = 1'b0;
    cfg.gain_manual = 6'($urandom_range(63));
    cfg.gain_min = 6'($urandom_range(10));
    cfg.gain_max = 6'(40 + $urandom_range(23));
    cfg.agc_window = 4'($urandom_range(1));
    cfg.agc_target = HIST_W'($urandom_range(200));
    cfg.agc_deadband = HIST_W'(1 + $urandom_range(29));
    $display("tb_dfe: irregular %0d, dc_shift %0d, fcw %h %h, shifts %0d %0d, window %0d",
             irregular, cfg.dc_shift, cfg.gps_fcw, cfg.glo_fcw, cfg.gps_shift, cfg.glo_shift,
             cfg.agc_window);
    model = new();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    cfg.agc_manual <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);

    // A run that saw too little counts as failed.
    if (model.inputs < CYCLES / 4) begin
      $error("only %0d input samples", model.inputs);
      errors++;
    end
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (model.dones_seen[b] < MIN_BLOCKS || model.pairs_checked[b] < MIN_PAIRS) begin
        $error("%s: only %0d blocks and %0d replayed pairs", model.band_name[b],
               model.dones_seen[b], model.pairs_checked[b]);
        errors++;
      end
    end
    if (model.windows < MIN_WINDOWS) begin
      $error("only %0d AGC windows", model.windows);
      errors++;
    end
    if (upper_hits < MIN_BOUNDARY || lower_hits < MIN_BOUNDARY) begin
      $error("only %0d and %0d windows on the upper and lower dead-band edges", upper_hits,
             lower_hits);
      errors++;
    end

    errors += model.errors;
    $display("tb_dfe: %0d inputs, %0d and %0d blocks, %0d and %0d pairs, %0d windows, %0d errors",
             model.inputs, model.dones_seen[GPS], model.dones_seen[GLO], model.pairs_checked[GPS],
             model.pairs_checked[GLO], model.windows, errors);
    $display(
        "tb_dfe: %0d and %0d windows on the dead-band edges, antenna disabled for cycles %0d to %0d",
        upper_hits, lower_hits, DISABLE_START, DISABLE_END - 1);
    $display("tb_dfe: %0d of %0d GPS and %0d of %0d GLONASS samples saturated", model.clipped[GPS],
             model.band_samples[GPS].size(), model.clipped[GLO], model.band_samples[GLO].size());
    if (errors == 0) begin
      $display("TEST PASSED: unit_dfe");
    end else begin
      $error("TEST FAILED: unit_dfe");
    end
    $finish;
  end


  localparam longint unsigned WATCHDOG_DEFAULT = 64'd100_000;

  `include "lmk_watchdog.svh"

endmodule
