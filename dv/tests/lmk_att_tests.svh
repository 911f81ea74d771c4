`include "lmk_att_truth.svh"

// ATTITUDE BENCH
// Twelve GPS satellites on antenna 0, each cloned onto antennas 1 to 3, and the 36 pairs of each
// satellite's slot on antenna 0 against its clones. Slot k tracks satellite k on antenna 0, and
// slot 12 j + k its clone on antenna j.
class lmk_att_bench extends lmk_acq_bench;

  localparam int unsigned SATS = 12;
  localparam int unsigned PAIRS = 36;

  lmk_att_truth          geometry;
  lmk_model_att          att;
  bit [31:0]             offset[PAIRS];
  int unsigned           slip_steps;         // half-cycle steps still to plant on the stepped slot
  int unsigned           stepped_slot = SATS * 2 + 7;
  bit [31:0]             slip_targets[$];    // epochs of the stepped commits
  int unsigned           aided_sat = 7;      // rates committed from the truth, so a slip can be planted
  int unsigned           half_sat = 4;       // its clone on antenna 3 starts half a cycle off
  int unsigned           half_antenna = 3;
  longint                start_block;
  longint unsigned       tic_first;
  int unsigned           tic_period = 40_000;
  int unsigned           aid_commits;

  function new(lmk_env env, string name);
    super.new(env, name, 1'b1);
    geometry = new(roll, gps_fcw, glo_fcw);
    att = new();
    sb.att = att;
  endfunction

  static function int unsigned pair_a(int unsigned p);
    return p % SATS;
  endfunction

  static function int unsigned pair_b(int unsigned p);
    return SATS * (p / SATS + 1) + p % SATS;
  endfunction

  // SATELLITES
  // Near the roll axis, so every antenna keeps its gain within a few dB, with code phases close
  // together, so every source dumps within a few microseconds of the others. Without noise the
  // other satellites set the C/N0, and the power only lifts the sum above the quantizer's step.
  // No two Dopplers lie a whole number of kilohertz apart, where two C/A codes correlate most.
  task place_satellites();
    int unsigned prns[SATS] = '{2, 5, 7, 10, 13, 15, 18, 21, 24, 27, 29, 31};
    for (int k = 0; k < SATS; k++) begin
      lmk_sat sat = add_gps(prns[k], 300.0 + 0.37 * k, -2750.0 + 473.3 * k);
      sat.azimuth = 0.5236 * k + 0.1;
      sat.off_axis = 0.20 + 0.03 * (k % 4);
      sat.cn0 = 60.0;
    end
  endtask

  // SOURCES
  // The carrier rate comes from the roll's truth at antenna 0, which holds the windup and the
  // antenna's motion, up to about 1 Hz beside the satellite's Doppler.
  task arm_sources();
    start_block = block_ahead(BAND_GPS, 6);
    for (int k = 0; k < SATS; k++) begin
      lmk_track_arm_t arm = truth(k, 0, start_block, 1);
      arm.carr_rate = lmk_att_truth::to_rate(geometry.slot_rate(k, 0, longint'(start_block) * 256), 4);
      arm_owned(k, arm, k != aided_sat);
    end
  endtask

  // QUIET TIME FOR A CLONE
  // The loops must not serve a dump of the source while the clone runs, because the model takes
  // the clone event at one point. The sources dump together once a millisecond, so the clone waits
  // until it has span cycles before the next burst.
  task wait_clear_of_dumps(int unsigned span);
    longint unsigned last_cycle;
    longint unsigned last_written;
    longint unsigned burst;
    forever begin
      model.advance(env.cycle());
      last_cycle = 0;
      last_written = 0;
      foreach (model.loop.trace[t]) begin
        if (model.loop.trace[t].slot >= SATS) continue;
        if (model.loop.trace[t].cycle > last_cycle) last_cycle = model.loop.trace[t].cycle;
        if (model.loop.trace[t].written > last_written) last_written = model.loop.trace[t].written;
      end
      burst = last_cycle;
      foreach (model.loop.trace[t])
        if (model.loop.trace[t].slot < SATS && model.loop.trace[t].cycle + 20_000 > last_cycle &&
            model.loop.trace[t].cycle < burst)
          burst = model.loop.trace[t].cycle;
      if (env.cycle() > last_written + 64 && env.cycle() + span + 3000 < burst + 80_000) return;
      env.wait_cycles(1000);
    end
  endtask

  // CLONES
  task clone_all();
    for (int j = 1; j < NUM_ANT; j++) begin
      for (int k = 0; k < SATS; k++) begin
        lmk_model_clone_e predicted;
        bit [1:0] resp;
        bit [3:0] status;
        int code_offset;
        int carr_offset;
        int freq_offset;
        wait_clear_of_dumps(2500);
        geometry_offsets(k, 0, j, env.fe.strobes + 2000, code_offset, carr_offset, freq_offset);
        if (k == half_sat && j == half_antenna) carr_offset += 32'h8000_0000;
        wait_round_offset(100);
        clone(clone_request(k, SATS * j + k, j, code_offset, carr_offset, freq_offset, 1, 0), predicted, resp);
        finish_clone(status);
        if (!status[1]) fail($sformatf("clone of slot %0d onto slot %0d did not end done", k, SATS * j + k));
        clone_loops();
        att.clone_event(env.cycle(), SATS * j + k);
      end
    end
  endtask

  // AIDED SATELLITE
  // The aided satellite's four slots take software rates from the truth at each antenna, one
  // commit per slot and millisecond, two epochs ahead. Half-cycle steps on the commits of one slot
  // plant a slip, one step an epoch.
  task aid();
    for (int j = 0; j < NUM_ANT; j++) begin
      int unsigned s = SATS * j + aided_sat;
      lmk_model_slot slot;
      bit accepted;
      bit req;
      real rate;
      longint unsigned centre;
      model.advance(env.cycle());
      slot = model.slots[s];
      if (slot.state != SLOT_RUNNING) continue;
      req = slot.rate_commits.size() % 2;
      if (req != slot.rate_applied) continue;
      centre = env.fe.strobes + 2 * 40_000 + 20_000;
      rate = geometry.slot_rate(aided_sat, j, centre);
      commit_rate(s, lmk_att_truth::to_rate(rate, 4), slot.code_rate,
                  (s == stepped_slot && slip_steps > 0) ? -16'sd32768 : 16'sd0, 16'sd0, slot.last_raised + 2,
                  accepted);
      if (!accepted) fail($sformatf("aiding commit of slot %0d refused", s));
      else aid_commits++;
      if (accepted && s == stepped_slot && slip_steps > 0) begin
        slip_steps--;
        slip_targets.push_back(slot.last_raised + 2);
      end
    end
  endtask

  // TRACKING PROFILE
  // The attitude profile of the attitude section, a third-order PLL at 25 Hz and 1 ms without the
  // FLL and with the pull-in profile's 4 Hz DLL. The sources are armed from the truth and the clones
  // copy a tracking source, so no pull-in is needed.
  task tracking_profile(int unsigned p);
    bit [15:0] base = lmk_reg_pkg::LOOP_PROFILE_BASE + 16'(p) * lmk_reg_pkg::LOOP_PROFILE_STRIDE;
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_CTRL, 32'h03);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_PLL_K1, 32'd1125434);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_PLL_K2, 32'd2755967);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_PLL_K3, 32'd21893);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_FLL_K1, 32'd0);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_FLL_K2, 32'd0);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_DLL_K1, 32'd879609);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_LOCK, 32'd0);
    model.loop.profile[p] = '{ctrl: 32'h03, pll_k: '{1125434, 2755967, 21893}, fll_k: '{0, 0}, dll_k: 879609,
                              lock_threshold: 16'd0, loss_time: 16'd0};
  endtask

  // ATTITUDE REGISTERS
  // lmk_att takes a write two cycles before its BVALID
  task att_write(bit [15:0] addr, bit [31:0] data);
    env.host.write(addr, data);
    att.write(env.axil.last_b_cycle - 2, addr, data);
  endtask

  task att_read(bit [15:0] addr, output bit [31:0] value);
    env.host.read(addr, value);
  endtask

  function bit [31:0] pair_word(int unsigned p, bit enable = 1'b1);
    return {enable, 17'h0, 6'(pair_b(p)), 2'h0, 6'(pair_a(p))};
  endfunction

  // Pair table away from the dumps, so the model's dump cycles and the table writes keep their
  // order, with offsets of up to 40 cycles either way
  task program_pairs(int unsigned share);
    wait_clear_of_dumps(2000);
    att_write(R_ATT_CTRL, 32'(share));
    for (int p = 0; p < PAIRS; p++) begin
      offset[p] = 32'($urandom_range(0, 80 * 65536) - 40 * 65536);
      att_write(R_ATT_PAIR_BASE + 16'(8 * p + 4), offset[p]);
      att_write(R_ATT_PAIR_BASE + 16'(8 * p), pair_word(p));
    end
  endtask

  // Input sample halfway between two code epochs of the sources, a multiple of four, at least
  // lead samples ahead
  function longint unsigned between_epochs(longint unsigned lead);
    longint unsigned m = env.fe.strobes + lead;
    real chips = roll.roll_code_chips(0, 0, m);
    real left = 1023.0 - (chips - 1023.0 * $floor(chips / 1023.0));
    longint unsigned epoch = m + longint'(left / (1.023e6 / 40.0e6));
    return 4 * ((epoch + 20_000) / 4);
  endfunction

  // RECORDS
  // As the clone tests read them, with the skipped-TIC error records counted apart
  task finish_att(output lmk_model_rec observed[$], output int unsigned skipped);
    lmk_model_rec rest[$];
    longint unsigned settle;
    env.wait_cycles(3000);
    drain();
    settle = env.cycle() - 2000;
    model.advance(env.cycle());
    att.follow(model, env.cycle());
    observed.delete();
    skipped = 0;
    foreach (drained[r]) begin
      lmk_model_rec rec = convert(drained[r]);
      observed.push_back(rec);
      if (rec.kind == REC_ERROR && rec.aux == ERR_TIC_SKIPPED) skipped += rec.word[0];
      else rest.push_back(rec);
    end
    foreach (observed[o])
      if (o > 0 && observed[o].seq != observed[o-1].seq + 1)
        fail($sformatf("sequence gap at ring record %0d: %0d after %0d", o, observed[o].seq, observed[o-1].seq));
    sb.allow_late_errors = model.late_total > 0;
    sb.check(model, rest, settle, 1'b1);
    foreach (sb.messages[m]) fail(sb.messages[m]);
    $display("%s: %0d records compared, %0d DIFF records predicted", name, sb.compared, att.expect_diff.size());
  endtask

  // GEOMETRY FROM THE LATCHES
  // Difference of the latched carrier phases of a pair at one TIC, against the truth, modulo one
  // cycle. Returns 0 if either latch is missing.
  function bit latched_difference(lmk_model_rec observed[$], int unsigned tic, int unsigned p,
                                  output real value, output longint unsigned t);
    bit found_a = 0;
    bit found_b = 0;
    bit [63:0] phase_a;
    bit [63:0] phase_b;
    foreach (observed[o]) begin
      if (observed[o].kind != REC_MEAS || observed[o].aux != 16'(tic)) continue;
      if (observed[o].slot == pair_a(p)) begin
        found_a = 1;
        phase_a = {observed[o].word[3], observed[o].word[4]};
        t = observed[o].sample_time;
      end
      if (observed[o].slot == pair_b(p)) begin
        found_b = 1;
        phase_b = {observed[o].word[3], observed[o].word[4]};
      end
    end
    if (!(found_a && found_b)) return 0;
    value = real'($signed(phase_a - phase_b)) / 4294967296.0;
    return 1;
  endfunction

endclass

class lmk_att_tests;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "track_att_roll":      att_roll(env, name, 1'b0);
      "track_att_roll_full": att_roll(env, name, 1'b1);
      default: found = 1'b0;
    endcase
  endtask

  // Results of one DIFF record
  typedef struct {
    int unsigned     tic;
    longint unsigned sample;
    int unsigned     pair;
    bit [31:0]       difference;
    bit [7:0]        flags;
    bit [31:0]       residual;
    longint unsigned seq;
  } lmk_att_result_t;

  static function void results_of(lmk_model_rec observed[$], ref lmk_att_result_t out[$]);
    out.delete();
    foreach (observed[o]) begin
      if (observed[o].kind != REC_DIFF) continue;
      for (int j = 0; j < observed[o].flags[2:0]; j++) begin
        lmk_att_result_t r;
        r.tic = observed[o].aux;
        r.sample = observed[o].sample_time;
        r.pair = observed[o].word[3 * j + 1][5:0];
        r.difference = observed[o].word[3 * j];
        r.flags = observed[o].word[3 * j + 1][15:8];
        r.residual = observed[o].word[3 * j + 2];
        r.seq = observed[o].seq;
        out.push_back(r);
      end
    end
  endfunction

  // DIFFERENCES DURING ROLL
  // Twelve noiseless GPS satellites on antenna 0 are cloned onto antennas 1 to 3 and the 36 pairs
  // are walked at every TIC. The short run takes 19 TICs 1 ms apart, and its last two come after
  // every pair has made the 17 sign comparisons that the half-cycle share needs. The full run spaces
  // its TICs 0.2 s, then 0.1 s, with a request that falls due while a TIC is open and is skipped.
  // Every DIFF record is compared with the model, and every result with the geometry. Planted on
  // the way: a target half a cycle off, a slip of two half-cycle steps on an aided slot, a slot
  // disabled before a TIC and cloned again later, and an offset written during a walk. The run
  // ends with a reset in the middle of a walk and the first access after it.
  static task att_roll(lmk_env env, string name, bit full);
    lmk_att_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_att_result_t results[$];
    longint unsigned tic_samples[$];
    int unsigned tics = full ? 8 : 19;
    int unsigned share = 17;
    int unsigned slip_tic = 11;               // the first step is committed for an epoch before it
    int unsigned disable_tic = 14;            // slot 17 is disabled before it
    int unsigned reclone_tic = 16;
    int unsigned write_tic = 17;              // pair 3's offset is written during its walk
    int unsigned settled_tic = tics - 1;      // from here on every pair is locked and decided
    int unsigned slip_pair = 19;              // slot 7 against slot 31
    int unsigned disabled_pair = 5;           // slot 5 against slot 17
    int unsigned half_pair = 2 * 12 + 4;      // slot 4 against slot 40
    bit [31:0] new_offset;
    // A new slot's carrier is held to the geometry from 15 ms after its start, as the attitude
    // section gives it
    longint unsigned settle = 600_000;
    longint unsigned settled_sample;
    int unsigned first_checked = 0;
    real worst = 0.0;
    int unsigned checked = 0;
    int integer_part[int];
    int unsigned slips_flagged = 0;
    int unsigned skipped_due = 0;
    int unsigned skipped;
    int unsigned slip_at[$];

    env.max_cycles = full ? 64'd200_000_000 : 64'd4_000_000;
    bench.place_satellites();
    bench.setup(1'b0);
    // +ATT_PULL_IN runs the slots on the pull-in profile instead, to show its phase errors
    if ($test$plusargs("ATT_PULL_IN")) bench.pull_in_profile(0);
    else bench.tracking_profile(0);
    bench.arm_sources();
    while (env.fe.strobes < bench.start_block * 256 + 2 * 40_000) env.wait_cycles(2000);
    bench.clone_all();
    settled_sample = env.fe.strobes + settle;
    $display("%s: 36 clones done at input sample %0d", name, env.fe.strobes);
    bench.program_pairs(share);

    // TIC SCHEDULE
    bench.tic_first = bench.between_epochs(2 * 40_000);
    tic_samples.push_back(bench.tic_first);
    for (int k = 1; k < tics; k++) begin
      longint unsigned spacing = !full ? 40_000 : (k == 1 ? 8_000_000 : 4_000_000);
      tic_samples.push_back(tic_samples[k - 1] + spacing);
    end
    env.host.write(R_TIC_PERIOD, full ? 32'd8_000_000 : 32'd40_000);
    env.host.write(R_TIC_FIRST_LO, bench.tic_first[31:0]);
    env.host.write(R_TIC_FIRST_HI, bench.tic_first[63:32]);
    env.host.write(R_TIC_CTRL, 32'h1);
    foreach (tic_samples[k]) bench.model.add_tic(tic_samples[k], 16'(k + 1), 2'b01);

    for (int k = 0; k < tics; k++) begin
      // Up to the due strobe of TIC k, aiding every millisecond
      while (env.fe.strobes + 6000 < tic_samples[k]) begin
        env.wait_cycles(full ? 40_000 : 8000);
        bench.aid();
        bench.model.advance(env.cycle());
        bench.att.follow(bench.model, env.cycle());
      end
      if (k % 5 == 0) begin
        int unsigned watched[4] = '{0, 16, 40, 31};
        string text = "";
        foreach (watched[w]) begin
          bit [31:0] lock;
          bit [31:0] cn0;
          env.host.read(env.host.slot_addr(watched[w], 32'(lmk_reg_pkg::ADDR_SLOT_LOOP)), lock);
          env.host.read(env.host.slot_addr(watched[w], 32'(lmk_reg_pkg::ADDR_SLOT_LOOP) + 4), cn0);
          text = {text, $sformatf("  slot %0d lock %h C/N0 %0.1f", watched[w], lock, real'(cn0) / 256.0)};
        end
        $display("%s: TIC %0d at input sample %0d:%s", name, k + 1, tic_samples[k], text);
      end
      if (full && k == 1) env.host.write(R_TIC_PERIOD, 32'd4_000_000);
      if (full && k == 3) begin
        // A request that falls due while this TIC is open is skipped
        while (env.fe.strobes < tic_samples[k] + 100) env.wait_cycles(20);
        env.host.write(R_TIC_CTRL, 32'h3);
        skipped_due++;
      end
      while (env.fe.strobes < tic_samples[k] + 1000) env.wait_cycles(500);

      // Events between TIC k and TIC k + 1
      if (!full && k + 3 == slip_tic) bench.slip_steps = 2;
      if (k + 2 == disable_tic) begin
        bit [1:0] resp;
        bench.wait_clear_of_dumps(500);
        env.host.disable_slot(17, resp);
        bench.model.disable_slot(17, env.axil.last_b_cycle);
      end
      if (k + 2 == reclone_tic) begin
        lmk_model_clone_e predicted;
        bit [1:0] resp;
        bit [3:0] status;
        int code_offset;
        int carr_offset;
        int freq_offset;
        bench.wait_clear_of_dumps(2500);
        bench.geometry_offsets(5, 0, 1, env.fe.strobes + 2000, code_offset, carr_offset, freq_offset);
        bench.wait_round_offset(100);
        bench.clone(bench.clone_request(5, 17, 1, code_offset, carr_offset, freq_offset, 1, 0), predicted, resp);
        bench.finish_clone(status);
        if (!status[1]) bench.fail("second clone onto slot 17 did not end done");
        bench.clone_loops();
        bench.att.clone_event(env.cycle(), 17);
      end
      if (k + 2 == write_tic) begin
        // Written in the walk of the next TIC, so it acts from the one after on
        longint unsigned close;
        while (env.fe.strobes + 2000 < tic_samples[k + 1]) begin
          env.wait_cycles(2000);
          bench.aid();
        end
        do begin
          env.wait_cycles(8);
          bench.model.advance(env.cycle());
        end while (!bench.model.tics[k + 1].due_seen);
        close = bench.model.tics[k + 1].due_cycle + 1537;
        if (env.cycle() < close + 6) env.wait_cycles(int'(close + 6 - env.cycle()));
        new_offset = bench.offset[3] + 32'h0001_8000;
        bench.att_write(R_ATT_PAIR_BASE + 16'(8 * 3 + 4), new_offset);
        if (env.axil.last_b_cycle < close + 3)
          bench.fail($sformatf("offset write answered in cycle %0d, before the walk from cycle %0d", env.axil.last_b_cycle,
                               close + 1));
      end
    end
    while (env.fe.strobes < tic_samples[tics - 1] + 2000) env.wait_cycles(500);
    env.host.write(R_TIC_CTRL, 32'h0);
    bench.finish_att(observed, skipped);
    if (skipped != skipped_due) bench.fail($sformatf("%0d TICs skipped, %0d requested to be", skipped, skipped_due));

    // The TIC after the epoch sample of each stepped commit must flag the slip
    foreach (bench.slip_targets[i]) begin
      foreach (observed[o]) begin
        if (observed[o].kind == REC_DUMP && observed[o].slot == bench.stepped_slot &&
            observed[o].aux == bench.slip_targets[i][15:0]) begin
          foreach (tic_samples[k])
            if (tic_samples[k] > observed[o].sample_time) begin
              slip_at.push_back(k + 1);
              break;
            end
          break;
        end
      end
    end
    if (!full && slip_at.size() != 2)
      bench.fail($sformatf("%0d of the two stepped commits found among the dumps of slot %0d", slip_at.size(),
                           bench.stepped_slot));

    // RESULTS AGAINST THE GEOMETRY
    results_of(observed, results);
    for (int unsigned tic = 1; tic <= tics; tic++) begin
      int unsigned count[8];
      int unsigned total = 0;
      foreach (count[f]) count[f] = 0;
      foreach (results[r])
        if (results[r].tic == tic) begin
          total++;
          foreach (count[f]) count[f] += results[r].flags[f];
        end
      $display("%s: TIC %0d, %0d results: SAT %0d HALF %0d UNDECIDED %0d SLIP %0d MISSING %0d UNLOCKED %0d RESTART %0d FRESH %0d",
               name, tic, total, count[0], count[1], count[2], count[3], count[4], count[5], count[6], count[7]);
    end
    foreach (results[r]) begin
      lmk_att_result_t x = results[r];
      int unsigned sat = lmk_att_bench::pair_a(x.pair);
      int unsigned antenna = lmk_att_bench::pair_b(x.pair) / lmk_att_bench::SATS;
      bit [31:0] in_effect = (x.pair == 3 && x.tic > write_tic) ? new_offset : bench.offset[x.pair];
      real value = real'($signed(x.difference)) / 65536.0;
      real truth = bench.geometry.difference(sat, 0, antenna, x.sample) - real'($signed(in_effect)) / 65536.0;
      real error = lmk_att_truth::wrap_cycle(value - truth);
      bit planted = x.pair == slip_pair || x.pair == disabled_pair;
      if (x.flags[3]) begin
        if (x.pair == slip_pair && x.tic inside {slip_at}) slips_flagged++;
        else bench.fail($sformatf("TIC %0d pair %0d: SLIP flagged without a planted step (residual %0d)", x.tic, x.pair,
                                  $signed(x.residual)));
      end
      if (x.pair == slip_pair && x.tic inside {slip_at} && !x.flags[3])
        bench.fail($sformatf("TIC %0d: step on slot 31 not flagged (flags %b residual %0d)", x.tic, x.flags,
                             $signed(x.residual)));
      if (x.tic == disable_tic && x.pair == disabled_pair && !x.flags[4])
        bench.fail($sformatf("TIC %0d: pair 5 with slot 17 disabled not flagged MISSING (flags %b)", x.tic, x.flags));
      if (x.tic == reclone_tic && x.pair == disabled_pair && !x.flags[6])
        bench.fail($sformatf("TIC %0d: pair 5 after slot 17 restarted not flagged RESTART (flags %b)", x.tic, x.flags));
      if (x.tic >= settled_tic && !planted) begin
        bit [7:0] want = x.pair == half_pair ? 8'h02 : 8'h00;
        if ((x.tic == settled_tic ? x.flags & 8'h7F : x.flags) != want)
          bench.fail($sformatf("TIC %0d pair %0d: flags %b at the end of the run, expected %b", x.tic, x.pair, x.flags,
                               want));
      end
      // An undecided result is checked modulo half a cycle, because its half cycle is not known yet
      if ((x.flags & 8'hF9) != 0 || x.sample < settled_sample) continue;
      if (first_checked == 0 || x.tic < first_checked) first_checked = x.tic;
      if (x.flags[2]) error = error - $floor(2.0 * error + 0.5) / 2.0;
      // Between the two steps the slot is half a cycle off
      if (x.pair == slip_pair && slip_at.size() == 2 && x.tic >= slip_at[0] && x.tic < slip_at[1]) continue;
      checked++;
      if ((error < 0 ? -error : error) > worst) worst = error < 0 ? -error : error;
      if (error > 0.02 || error < -0.02)
        bench.fail($sformatf("TIC %0d pair %0d: difference %0.4f cycle off the geometry", x.tic, x.pair, error));
      begin
        int whole = int'($floor(value - truth + 0.5));
        if (planted || x.flags[2]) continue;
        if (!integer_part.exists(x.pair)) integer_part[x.pair] = whole;
        else if (integer_part[x.pair] != whole)
          bench.fail($sformatf("TIC %0d pair %0d: whole cycles moved from %0d to %0d", x.tic, x.pair,
                               integer_part[x.pair], whole));
      end
    end
    if (!full && slips_flagged != 2) bench.fail($sformatf("%0d of the two planted half-cycle steps flagged", slips_flagged));
    if (checked < 36 * 2) bench.fail($sformatf("only %0d unflagged results to check against the geometry", checked));
    $display("FIGURE %s: %0d DIFF results, %0d unflagged or only undecided from TIC %0d on within %0.4f cycle of the geometry (limit 0.02), %0d slips flagged, %0d aiding commits",
             name, results.size(), checked, first_checked, worst, slips_flagged, bench.aid_commits);

    // +ATT_DIAG lists each slot's latched carrier against the truth and every prompt, for the
    // breakdown of an error into the slots of its pair
    if ($test$plusargs("ATT_DIAG")) diagnose(bench, observed);

    // RECORD ORDER
    // The DIFF records of a TIC follow its TIC record and come before the next TIC's measurements
    foreach (observed[o]) begin
      if (observed[o].kind != REC_DIFF) continue;
      for (int q = o - 1; q >= 0; q--) begin
        if (observed[q].kind == REC_TIC) begin
          if (observed[q].aux != observed[o].aux)
            bench.fail($sformatf("DIFF record of TIC %0d after the TIC record of TIC %0d", observed[o].aux, observed[q].aux));
          break;
        end
        if (observed[q].kind == REC_MEAS && observed[q].aux != observed[o].aux)
          bench.fail($sformatf("DIFF record of TIC %0d after a measurement of TIC %0d", observed[o].aux, observed[q].aux));
      end
    end

    reset_in_walk(env, bench, name);
  endtask

  static function void diagnose(lmk_att_bench bench, lmk_model_rec observed[$]);
    foreach (observed[o]) begin
      lmk_model_rec r = observed[o];
      if (r.kind == REC_MEAS && r.slot < 48) begin
        int unsigned sat = r.slot % 12;
        int unsigned antenna = r.slot / 12;
        real phase = real'(r.word[3]) + real'(r.word[4]) / 4294967296.0;
        real truth = bench.geometry.slot_cycles(sat, antenna, r.sample_time);
        real rate = real'($signed(r.word[5])) / 4294967296.0 / 4.0;
        real truth_rate = bench.geometry.slot_rate(sat, antenna, r.sample_time);
        $display("ATTDIAG MEAS %0d %0d %0d %0.6f %0.4f", r.aux, r.slot, r.sample_time,
                 lmk_att_truth::wrap_cycle(phase - truth), (rate - truth_rate) * 40.0e6);
      end
      if (r.kind == REC_DUMP && r.slot < 48)
        $display("ATTDIAG DUMP %0d %0d %0d %0d %0d %0d %0d %0d %0d", r.slot, r.aux, r.sample_time,
                 $signed(r.word[0]), $signed(r.word[1]), $signed(r.word[2]), $signed(r.word[3]),
                 $signed(r.word[4]), $signed(r.word[5]));
    end
  endfunction

  // RESET IN THE MIDDLE OF A WALK
  // One more TIC, a reset a few cycles into its walk, and an attitude read and write held on the
  // register port through the reset, so both are the first accesses after it
  static task reset_in_walk(lmk_env env, lmk_att_bench bench, string name);
    longint unsigned t = 4 * ((env.fe.strobes + 4000) / 4);
    longint unsigned close;
    longint unsigned first_out;
    bit [31:0] value;
    bit [31:0] data;
    bit [1:0] read_resp;
    bit [1:0] write_resp;
    int unsigned at;
    env.host.write(R_TIC_PERIOD, 32'd40_000);
    env.host.write(R_TIC_FIRST_LO, t[31:0]);
    env.host.write(R_TIC_FIRST_HI, t[63:32]);
    env.host.write(R_TIC_CTRL, 32'h1);
    bench.model.add_tic(t, 16'(bench.model.tics.size() + 1), 2'b01);
    do begin
      env.wait_cycles(8);
      bench.model.advance(env.cycle());
    end while (!bench.model.tics[$].due_seen);
    close = bench.model.tics[$].due_cycle + 1537;
    at = 4 + $urandom_range(0, 10);
    while (env.cycle() < close + at) @(posedge env.tb.clk);
    #(1 + $urandom_range(0, 8));
    env.tb.rst_n = 1'b0;
    env.fe.listeners.delete();
    env.fe.period = 32'hFFFF_FFFF;
    env.axil.abort();
    $display("%s: reset %0d cycles into the walk of the TIC at input sample %0d", name, at, t);
    value = $urandom;
    env.axil_vif.arvalid <= 1'b1;
    env.axil_vif.araddr <= R_ATT_CTRL;
    env.axil_vif.awvalid <= 1'b1;
    env.axil_vif.awaddr <= R_ATT_PAIR_BASE + 16'(4);
    env.axil_vif.wvalid <= 1'b1;
    env.axil_vif.wdata <= value;
    env.axil_vif.wstrb <= 4'hF;
    repeat (6) @(posedge env.tb.clk);
    env.tb.rst_n <= 1'b1;
    env.host.rd_index = 0;
    repeat (3) @(negedge env.tb.clk);
    first_out = env.cycle();
    fork
      begin
        while (env.axil_vif.arready !== 1'b1 && env.cycle() < first_out + 2000) @(negedge env.tb.clk);
        @(posedge env.tb.clk);
        env.axil_vif.arvalid <= 1'b0;
        env.axil_vif.rready <= 1'b1;
        do @(negedge env.tb.clk); while (env.axil_vif.rvalid !== 1'b1 && env.cycle() < first_out + 3000);
        data = env.axil_vif.rdata;
        read_resp = env.axil_vif.rresp;
        @(posedge env.tb.clk);
        env.axil_vif.rready <= 1'b0;
      end
      begin
        while (env.axil_vif.awready !== 1'b1 && env.cycle() < first_out + 2000) @(negedge env.tb.clk);
        @(posedge env.tb.clk);
        env.axil_vif.awvalid <= 1'b0;
      end
      begin
        while (env.axil_vif.wready !== 1'b1 && env.cycle() < first_out + 2000) @(negedge env.tb.clk);
        @(posedge env.tb.clk);
        env.axil_vif.wvalid <= 1'b0;
      end
    join
    env.axil_vif.bready <= 1'b1;
    do @(negedge env.tb.clk); while (env.axil_vif.bvalid !== 1'b1 && env.cycle() < first_out + 3000);
    write_resp = env.axil_vif.bresp;
    @(posedge env.tb.clk);
    env.axil_vif.bready <= 1'b0;
    lmk_check(read_resp == RESP_OKAY && data == 32'd24,
              $sformatf("%s: ATT_CTRL read held through the reset gave %h resp %0d, reset value 24", name, data, read_resp));
    lmk_check(write_resp == RESP_OKAY, $sformatf("%s: ATT_OFFSET[0] write held through the reset answered %0d", name,
                                                 write_resp));
    env.host.read(R_ATT_PAIR_BASE + 16'(4), data);
    lmk_check(data == value, $sformatf("%s: ATT_OFFSET[0] reads %h after the first write %h", name, data, value));
    env.host.read(R_ATT_PAIR_BASE, data);
    lmk_check(data == 0, $sformatf("%s: ATT_PAIR[0] reads %h after the reset", name, data));
    env.host.read(R_ATT_PAIR_BASE + 16'(8 * 35), data);
    lmk_check(data == 0, $sformatf("%s: ATT_PAIR[35] reads %h after the reset", name, data));
    env.host.read(R_ATT_SLIP, data);
    lmk_check(data == 32'h4000, $sformatf("%s: ATT_SLIP reads %h after the reset", name, data));
    env.host.read(R_ATT_STATUS, data);
    lmk_check(data == 0, $sformatf("%s: ATT_STATUS reads %h after the reset", name, data));
    env.host.read(R_ATT_SLIPS, data);
    lmk_check(data == 0, $sformatf("%s: ATT_SLIPS reads %h after the reset", name, data));

    // No DIFF record of the cut walk reaches a ring set up again, and a TIC with no pair enabled
    // writes none either
    env.host.setup_ring(32'h0050_0000, 64);
    env.fe.period = 2;
    t = 4 * ((env.fe.strobes + 4000) / 4);
    env.host.write(R_TIC_CTRL, 32'h2);
    env.wait_cycles(6000);
    begin
      lmk_record recs[$];
      int unsigned tic_records = 0;
      env.host.drain(recs);
      foreach (recs[r]) begin
        if (recs[r].type_ == 8'(REC_DIFF)) bench.fail($sformatf("DIFF record after the reset: TIC %0d", recs[r].aux));
        if (recs[r].type_ == 8'(REC_TIC)) tic_records++;
      end
      if (tic_records != 1) bench.fail($sformatf("%0d TIC records for one request after the reset", tic_records));
    end
  endtask

endclass
