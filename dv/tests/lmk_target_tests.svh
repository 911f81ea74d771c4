class lmk_target_tests;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "target_ttime_short": target_ttime(env, name, 1'b0, 48.0, 12, 20);
      "target_ttime":       target_ttime(env, name, 1'b0, 48.0, 100, 200);
      "target_ttime_sigma": target_ttime(env, name, 1'b1, 45.0, 100, 200);
      default: found = 1'b0;
    endcase
  endtask

  // Transmission time by the thesis formulas (sections 2.2.5.3 and 2.3.5.3): whole bits of 20 ms
  // counted from the epoch count, whole code periods since the bit edge and the code phase.
  static function real transmission_time(bit glonass, bit [31:0] word[12], output bit on_grid);
    longint epoch = longint'(word[0]);
    int unsigned chip = word[1][9:0];
    int unsigned ms = word[1][20:16];
    real chip_rate = glonass ? 0.511e6 : 1.023e6;
    on_grid = (epoch - ms) % 20 == 0;
    return 20.0e-3 * real'((epoch - ms) / 20) + 1.0e-3 * ms + (chip + real'(word[2]) / 4294967296.0) / chip_rate;
  endfunction

  // TRANSMISSION TIME AT THE TOP LEVEL
  // A GPS and a GLONASS slot on the hardware loops, armed from the generator's truth, switch to
  // the dynamic profile at a bit edge and latch at a TIC every millisecond from settle_ms on. Each
  // latch is turned into a transmission time and compared with the generator's at the TIC sample.
  // Without noise every latch must lie within 2 ns, and at 45 dB-Hz the standard deviation over
  // the window must stay within 10 ns. Simulated duration is settle_ms + window_ms + 4 ms.
  static task target_ttime(lmk_env env, string name, bit noise, real cn0, int unsigned settle_ms,
                           int unsigned window_ms);
    lmk_loop_bench bench = new(env, name);
    lmk_loop_coeffs pull_in;
    lmk_loop_coeffs dynamic;
    lmk_model_rec observed[$];
    int slots[2] = '{7, 30};
    int unsigned antennas[2] = '{1, 2};
    lmk_sat sats[2];
    longint starts[2];
    longint unsigned first_tic;
    real sum[2];
    real sum_sq[2];
    real peak[2];
    int unsigned count[2];

    sats[0] = bench.add_gps(9, 410.0, 1800.0);
    sats[1] = bench.add_glo(3, 150.0, -1200.0);
    foreach (sats[k]) sats[k].cn0 = cn0;
    env.max_cycles = 64'(settle_ms + window_ms + 10) * 80_000;
    bench.setup(noise);

    // Profiles as tabled in the loop specification
    pull_in = new(15.0, 2, 10.0, 4.0, 1);
    dynamic = new(30.0, 3, 2.0, 0.5, 5);
    pull_in.pll_k = '{762921, 942405, 0};
    pull_in.fll_k = '{64949878, 0};
    pull_in.dll_k = 879609;
    dynamic.pll_k = '{4658893, 11457992, 101799};
    dynamic.fll_k = '{10687488, 16888};
    dynamic.dll_k = 109951;
    bench.profile(0, 32'h0A, pull_in, 16'd6656, 16'd100);
    bench.profile(1, 32'h0F, dynamic, 16'd6656, 16'd500);
    starts = '{bench.block_ahead(BAND_GPS, 8), bench.block_ahead(BAND_GLO, 16)};
    foreach (slots[k]) begin
      lmk_track_arm_t arm = bench.from_truth(k, antennas[k], starts[k], 1);
      lmk_ctx_pkg::ctx_mode_t mode = '0;
      bit accepted;
      arm.wipe = arm.band == BAND_GLO;
      bench.arm_owned(slots[k], arm, 1'b1, 1'b0);

      // Dynamic profile from the second bit edge on
      mode.target = arm.epoch + 10;
      while (mode.target % 20 != 0) mode.target++;
      mode.align = 1'b1;
      mode.int_len = 5;
      mode.spacing = 4;
      mode.wipe = arm.wipe;
      mode.profile = 1;
      bench.commit_mode(slots[k], mode, accepted);
      if (!accepted) bench.fail($sformatf("slot %0d mode commit refused", slots[k]));
      sum[k] = 0.0;
      sum_sq[k] = 0.0;
      peak[k] = 0.0;
      count[k] = 0;
    end

    first_tic = 4 * ((64'(starts[1]) * 128 + 64'(settle_ms) * 40_000) / 4);
    bench.periodic_tic(first_tic, 40_000, window_ms);
    while (env.fe.strobes < first_tic + 64'(window_ms + 2) * 40_000) env.wait_cycles(2000);
    env.host.write(R_TIC_CTRL, 32'h0);
    env.wait_cycles(3000);
    bench.drain();
    foreach (bench.drained[r]) observed.push_back(lmk_track_bench::convert(bench.drained[r]));

    foreach (observed[o]) begin
      foreach (slots[k]) begin
        bit on_grid;
        real measured;
        real truth;
        real error;
        if (observed[o].kind != REC_MEAS || observed[o].slot != slots[k] || observed[o].sample_time < first_tic) continue;
        measured = transmission_time(sats[k].glonass, observed[o].word, on_grid);
        truth = env.gen.code_chips(k, antennas[k], observed[o].sample_time) / (sats[k].glonass ? 0.511e6 : 1.023e6);
        error = (measured - truth) * 1.0e9;
        if (!on_grid) bench.fail($sformatf("slot %0d TIC %0d: epoch %0d and ms-in-bit %0d are off the bit grid",
                                           slots[k], observed[o].aux, observed[o].word[0], observed[o].word[1][20:16]));
        sum[k] += error;
        sum_sq[k] += error * error;
        if ((error < 0 ? -error : error) > peak[k]) peak[k] = error < 0 ? -error : error;
        count[k]++;
        if (!noise && (error > 2.0 || error < -2.0))
          bench.fail($sformatf("slot %0d TIC %0d: transmission time %0.3f ns off the truth, target 2 ns", slots[k],
                               observed[o].aux, error));
      end
    end

    foreach (slots[k]) begin
      real mean = count[k] > 0 ? sum[k] / count[k] : 0.0;
      real variance = count[k] > 1 ? (sum_sq[k] - count[k] * mean * mean) / (count[k] - 1) : 0.0;
      real sigma = variance > 0.0 ? $sqrt(variance) : 0.0;
      string system = sats[k].glonass ? "GLONASS" : "GPS";
      if (count[k] < window_ms / 2) bench.fail($sformatf("slot %0d latched at %0d of %0d TICs", slots[k], count[k], window_ms));
      $display("FIGURE %s transmission time %s at %0.0f dB-Hz%s: mean %0.3f ns, standard deviation %0.3f ns, peak %0.3f ns over %0d TICs from %0d ms, target %s",
               name, system, cn0, noise ? "" : " without noise", mean, sigma, peak[k], count[k], settle_ms,
               noise ? "deviation at most 10 ns" : "every latch within 2 ns");
      if (noise && sigma > 10.0)
        bench.fail($sformatf("%s transmission time deviation %0.2f ns at %0.0f dB-Hz, target 10 ns", system, sigma, cn0));
    end
  endtask

endclass
