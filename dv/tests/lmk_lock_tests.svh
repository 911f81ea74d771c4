class lmk_lock_tests;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "loop_cn0_lock": loop_cn0_lock(env, name, 20);
      "loop_cn0_lock_5ms": loop_cn0_lock(env, name, 5);
      default: found = 1'b0;
    endcase
  endtask

  // C/N0 READING AT LOCK
  // Two GPS slots on the hardware loops at 45 dB-Hz, each satellite facing antenna 0. Slot 14 is
  // armed into a profile of the run's length (20 ms, or 5 ms with the dynamic profile's
  // bandwidths) with the partial on the bit edge (at 5 ms on the bit's 5 ms grid), so its first
  // TRACK dump is the first with the first carrier step applied. Slot 15 locks at 1 ms on the
  // pull-in profile and a mode update on a bit edge moves it to the same profile, so its estimator
  // restarts at the length change. The loop words of both slots are compared with the model after
  // every dump. From the dump that shows phase lock (for slot 15 the first dump at the run's
  // length, or a later one if phase lock drops) the reading must come within 2 dB of the truth
  // and stay there for three dumps in a row, the third no later than the 40th dump after phase
  // lock. The first dump at the length is not counted, because it has no pair. The run ends when both slots have done so. Simulated duration about 640 ms at 20 ms, up
  // to 1.1 s, and about 245 ms at 5 ms, up to 400 ms. For a diagnosis, +LOCK_PROMPTS prints every
  // prompt, +LOCK_OTHER_CN0 sets the C/N0 of slot 14's satellite and +LOCK_GPS_SHIFT the GPS
  // requantizer shift.
  static task loop_cn0_lock(lmk_env env, string name, int unsigned length);
    localparam int unsigned SLOTS = 2;
    localparam real TRUTH = 45.0;
    localparam int unsigned IN_A_ROW = 3;
    localparam int unsigned WITHIN = 40;
    lmk_loop_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_loop_coeffs long_profile;
    int unsigned slots[SLOTS] = '{14, 15};
    string cases[SLOTS] = '{"first carrier step", "length change"};
    lmk_track_arm_t arms[SLOTS];
    lmk_sat sats[SLOTS];
    int unsigned seen[SLOTS];
    int lock_dump[SLOTS];       // dump at the run's length that showed phase lock, -1 before
    int unsigned long_dumps[SLOTS];  // dumps at the run's length
    int unsigned in_a_row[SLOTS];
    bit done[SLOTS];
    longint start;
    longint unsigned limit;
    int unsigned run_ms = (length == 20) ? 1100 : 400;
    lmk_ctx_pkg::ctx_mode_t mode;
    bit accepted;
    bit prompts = $test$plusargs("LOCK_PROMPTS");
    int other_cn0;
    int gps_shift;

    sats[0] = bench.add_gps(6, 400.0, 1300.0);
    sats[1] = bench.add_gps(17, 700.0, -900.0);
    foreach (sats[k]) begin
      sats[k].cn0 = TRUTH;
      sats[k].azimuth = 0.0;
    end
    // A diagnosis can weaken the first satellite, so slot 15 runs on the same noise without it
    if ($value$plusargs("LOCK_OTHER_CN0=%d", other_cn0)) sats[0].cn0 = real'(other_cn0);
    // The GPS ring holds the noise near 4 LSB rms. The track bench's shift of 11 leaves it near
    // 16 LSB rms against the ring's -8 to 7 at the generator's gain word, which takes 1 to 2 dB
    // of the C/N0 under test before the loop sees it.
    bench.gps_shift = 13;
    if ($value$plusargs("LOCK_GPS_SHIFT=%d", gps_shift)) bench.gps_shift = gps_shift;
    if (length == 20) long_profile = new(8.0, 3, 1.0, 0.5, 20);
    else long_profile = new(30.0, 3, 2.0, 0.5, length);
    env.max_cycles = 64'(run_ms + 100) * 80_000;
    bench.setup();
    bench.standard_profiles();
    bench.profile(4, 32'h0F, long_profile, 16'd6656, 16'd500);
    start = bench.block_ahead(BAND_GPS, 8);

    // ARM
    // The first integration starts on the first epoch after the start block
    arms[0] = bench.offset_truth(0, 0, start, length, 0.0, 0.0);
    arms[0].partial = (length - (arms[0].epoch + 1) % length) % length;
    arms[0].profile = 4;
    arms[1] = bench.offset_truth(1, 0, start, 1, 0.0, 0.0);
    arms[1].profile = 0;
    foreach (slots[k]) begin
      bench.arm_owned(slots[k], arms[k], 1'b1, 1'b0);
      seen[k] = 0;
      lock_dump[k] = -1;
      long_dumps[k] = 0;
      in_a_row[k] = 0;
      done[k] = 1'b0;
    end

    // Run's length from the second bit edge 40 ms on, with its profile
    mode = '0;
    mode.target = arms[1].epoch + 40;
    while (mode.target % 20 != 0) mode.target++;
    mode.align = 1'b1;
    mode.int_len = 5'(length);
    mode.spacing = 4;
    mode.profile = 4;
    bench.commit_mode(slots[1], mode, accepted);
    if (!accepted) bench.fail($sformatf("slot %0d mode update refused", slots[1]));
    $display("%s: slot %0d armed at epoch %0d at %0d ms with partial %0d, slot %0d at 1 ms until epoch %0d", name,
             slots[0], arms[0].epoch, length, arms[0].partial, slots[1], mode.target);

    // EVERY DUMP
    limit = start * 256 + 64'(run_ms) * 40_000;
    while (!(done[0] && done[1]) && env.fe.strobes < limit) begin
      env.wait_cycles(1000);
      bench.model.advance(env.cycle());
      foreach (slots[k]) begin
        lmk_loop_trace_t entry;
        real reading;
        int after;
        if (bench.model.expect_slot[slots[k]].size() == seen[k] || (done[k] && !prompts)) continue;
        seen[k] = bench.model.expect_slot[slots[k]].size();
        bench.check_loop_words(slots[k], $sformatf("%s dump %0d", cases[k], seen[k]));
        if (!bench.loop_trace(slots[k], entry)) continue;
        // The prompt of the dump as the model's state keeps it, for an estimate offline
        if (prompts)
          $display("%s: prompt slot %0d epoch %0d length %0d stage %0d i %0d q %0d shift %0d", name, slots[k],
                   entry.epoch, entry.length, entry.stage, bench.model.loop.state[slots[k]].pp_i,
                   bench.model.loop.state[slots[k]].pp_q, bench.model.loop.state[slots[k]].ps);
        if (done[k]) continue;
        if (entry.length != length || entry.stage != LOOP_TRACK) continue;
        long_dumps[k]++;
        if (lock_dump[k] < 0 && entry.phase_lock) lock_dump[k] = long_dumps[k];
        if (lock_dump[k] < 0) continue;
        after = long_dumps[k] - lock_dump[k];
        // The first dump at the length has no pair, so it still shows the reading from before
        if (long_dumps[k] == 1) continue;
        reading = real'(entry.cn0) / 256.0;
        if (reading - TRUTH <= 2.0 && TRUTH - reading <= 2.0) in_a_row[k]++;
        else in_a_row[k] = 0;
        $display("%s: slot %0d (%s) dump %0d at %0d ms, %0d after phase lock, C/N0 %0.2f dB-Hz, phase lock %0d power lock %0d",
                 name, slots[k], cases[k], long_dumps[k], length, after, reading, entry.phase_lock, entry.power_lock);
        if (in_a_row[k] == IN_A_ROW) begin
          done[k] = 1'b1;
          $display("%s: slot %0d (%s) within 2 dB of %0.1f dB-Hz from %0d dumps after phase lock", name, slots[k],
                   cases[k], TRUTH, after - int'(IN_A_ROW) + 1);
        end else if (after >= int'(WITHIN)) begin
          done[k] = 1'b1;
          bench.fail($sformatf("slot %0d (%s): C/N0 %0.2f dB-Hz %0d dumps after phase lock, not within 2 dB of %0.1f for %0d dumps in a row",
                               slots[k], cases[k], reading, after, TRUTH, IN_A_ROW));
        end
      end
    end
    foreach (slots[k]) begin
      if (!done[k])
        bench.fail($sformatf("slot %0d (%s): %0d dumps at %0d ms by the end of the run, phase lock on dump %0d",
                             slots[k], cases[k], long_dumps[k], length, lock_dump[k]));
    end
    bench.finish(observed);
  endtask

endclass
