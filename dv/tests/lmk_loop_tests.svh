// Hands every software-loop commit to the model, which predicts its answer and applies it
class lmk_loop_commit_hook extends lmk_commit_listener;
  lmk_track_bench bench;

  function new(lmk_track_bench bench);
    this.bench = bench;
  endfunction

  virtual function void committed(int unsigned slot, bit [31:0] carr_rate, bit [31:0] code_rate,
                                  bit [31:0] target, bit [1:0] resp, longint unsigned b_cycle);
    lmk_ctx_pkg::ctx_rate_a_t rate_a;
    lmk_ctx_pkg::ctx_rate_b_t rate_b;
    rate_a.carr_rate = carr_rate;
    rate_a.code_rate = code_rate;
    rate_b = '0;
    rate_b.target = target;
    void'(bench.record_commit(slot, 1'b1, resp, b_cycle, rate_a, rate_b, '0));
    if ($test$plusargs("DEBUG_COMMITS"))
      $display("commit slot %0d target %0d carr %h code %h resp %0d cycle %0d", slot, target, carr_rate,
               code_rate, resp, b_cycle);
  endfunction
endclass

// Loop coefficients from bandwidths, by the formulas of the loop specification
class lmk_loop_coeffs;
  bit [31:0] pll_k[3];
  bit [31:0] fll_k[2];
  bit [31:0] dll_k;

  function new(real pll_bandwidth, int unsigned order, real fll_bandwidth, real dll_bandwidth,
               int unsigned int_len, real tap_offset = 0.5);
    real t = 1.0e-3 * int_len;
    real n = 10_000.0 * int_len;
    real beta = (order == 3) ? 1.04 : 0.625;
    real rho = $exp(-pll_bandwidth * t / beta);
    real kappa[3];
    real rf;
    real phi1;
    real phi2;

    // The FLL is one order below the PLL
    if (order == 3) begin
      real a;
      real b;
      real u;
      rf = $exp(-fll_bandwidth * t / 0.625);
      a = 2.0 * rf * rf * (rf - 1.0) ** 2;
      b = 4.0 * rf * (rf - 1.0) ** 2 + 4.0 * rf * rf * (rf - 1.0);
      u = (a / (rf + 1.0) - b) / (rf + 1.0);
      phi1 = u * rf + a / (rf + 1.0);
      phi2 = u - phi1;
    end else begin
      rf = $exp(-fll_bandwidth * t / 0.25);
      phi1 = 2.0 * rf * rf * (1.0 - rf) / (1.0 + rf);
      phi2 = 0.0;
    end

    if (order == 3) begin
      real q = 3.0 - 3.0 * rho;
      real c2 = 6.0 * rho * (rho + q);
      real c1 = -2.0 * rho * rho * (rho + 3.0 * q);
      real c0 = 2.0 * rho ** 3 * q;
      kappa[0] = (c2 + c0 - c1 - 8.0) / 8.0;
      kappa[1] = 2.0 * kappa[0] - c0;
      kappa[2] = c1 + 2.0 + 4.0 * kappa[0];
    end else begin
      real q = 2.0 - 2.0 * rho;
      kappa[1] = rho * rho + 2.0 * rho * q - 1.0 - rho * rho * q;
      kappa[0] = (kappa[1] + 2.0 * rho * rho * q) / 2.0;
      kappa[2] = 0.0;
    end
    pll_k[0] = 32'(longint'($floor(kappa[0] * 2.0 ** 24 + 0.5)));
    pll_k[1] = 32'(longint'($floor(kappa[1] * 2.0 ** 44 / n + 0.5)));
    pll_k[2] = 32'(longint'($floor(kappa[2] * 2.0 ** 44 / (n * int_len) + 0.5)));
    fll_k[0] = 32'(longint'($floor(phi1 * 2.0 ** 44 / n + 0.5)));
    fll_k[1] = 32'(longint'($floor(phi2 * 2.0 ** 44 / (n * int_len) + 0.5)));
    dll_k = 32'(longint'($floor(4.0 * dll_bandwidth * t * (1.0 - tap_offset) / 2.0 * 2.0 ** 41 / n + 0.5)));
  endfunction
endclass

// Track bench with the loops and bit synchronization in the model
class lmk_loop_bench extends lmk_track_bench;

  bit [31:0] epoch_offset;         // added to the truth's epoch count at the arm

  function new(lmk_env env, string name);
    int unsigned cycles;
    super.new(env, name);
    sb.max_reports = 30;
    if ($value$plusargs("LOOP_DUMP_CYCLES=%d", cycles)) model.loop_dump_cycles = cycles;
  endfunction

  // Profile into the register block and the model
  task profile(int unsigned index, bit [31:0] ctrl, lmk_loop_coeffs coeffs, bit [15:0] lock_threshold,
               bit [15:0] loss_time);
    env.host.write_profile(index, ctrl, coeffs.pll_k, coeffs.fll_k, coeffs.dll_k, lock_threshold, loss_time);
    model.loop.profile[index].ctrl = ctrl;
    model.loop.profile[index].pll_k = coeffs.pll_k;
    model.loop.profile[index].fll_k = coeffs.fll_k;
    model.loop.profile[index].dll_k = coeffs.dll_k;
    model.loop.profile[index].lock_threshold = lock_threshold;
    model.loop.profile[index].loss_time = loss_time;
  endtask

  // Pull-in in profile 0 and dynamic in profile 1, as tabled in the loop specification
  task standard_profiles(bit [15:0] lock_threshold = 16'd6656);
    lmk_loop_coeffs pull_in = new(15.0, 2, 10.0, 4.0, 1);
    lmk_loop_coeffs dynamic = new(30.0, 3, 2.0, 0.5, 5);
    lmk_check(pull_in.pll_k[0] == 762921 && pull_in.pll_k[1] == 942405 && pull_in.fll_k[0] == 64949878 &&
              pull_in.fll_k[1] == 0 && pull_in.dll_k == 879609,
              "pull-in coefficients from the bandwidth formulas differ from the specification's table");
    lmk_check(dynamic.pll_k[0] == 4658893 && dynamic.pll_k[1] == 11457992 && dynamic.pll_k[2] == 101799 &&
              dynamic.fll_k[0] == 10687488 && dynamic.fll_k[1] == 16888 && dynamic.dll_k == 109951,
              "dynamic coefficients from the bandwidth formulas differ from the specification's table");
    profile(0, 32'h0A, pull_in, lock_threshold, 16'd100);
    profile(1, 32'h0F, dynamic, lock_threshold, 16'd500);
  endtask

  task bsync(bit auto_align, int unsigned int_len, int unsigned profile_index, int unsigned gps_threshold,
             int unsigned gps_margin, int unsigned glo_threshold, int unsigned glo_margin,
             int unsigned mark_errors);
    env.host.write(lmk_reg_pkg::ADDR_BSYNC_CTRL, (32'(profile_index) << lmk_reg_pkg::BSYNC_CTRL_PROFILE_LSB) |
                   (32'(int_len) << lmk_reg_pkg::BSYNC_CTRL_INT_LEN_LSB) | 32'(auto_align));
    env.host.write(lmk_reg_pkg::ADDR_BSYNC_GPS, {16'(gps_margin), 16'(gps_threshold)});
    env.host.write(lmk_reg_pkg::ADDR_BSYNC_GLO, {16'(glo_margin), 16'(glo_threshold)});
    env.host.write(lmk_reg_pkg::ADDR_BSYNC_MARK, mark_errors);
    model.bsync.cfg.auto_align = auto_align;
    model.bsync.cfg.int_len = int_len;
    model.bsync.cfg.profile = profile_index;
    model.bsync.cfg.gps_threshold = gps_threshold;
    model.bsync.cfg.gps_margin = gps_margin;
    model.bsync.cfg.glo_threshold = glo_threshold;
    model.bsync.cfg.glo_margin = glo_margin;
    model.bsync.cfg.mark_errors = mark_errors;
  endtask

  // Arm with the owner bits of the two channels
  task arm_owned(int unsigned slot, lmk_track_arm_t arm, bit rate_hw, bit mode_hw);
    lmk_ctx_pkg::ctx_param_t param;
    lmk_ctx_pkg::ctx_ctrl_t  ctrl;
    lmk_ctx_pkg::ctx_rates_t rates;
    lmk_ctx_pkg::ctx_code_t  code;
    bit [63:0] words[5];
    bit [1:0] resp;
    bit predicted;
    param = '0;
    param.start_block = 16'(arm.start_block);
    param.profile = 3'(arm.profile);
    param.mode_hw = mode_hw;
    param.rate_hw = rate_hw;
    param.fdma = 4'(arm.fdma);
    param.prn = 6'(arm.prn);
    param.antenna = 2'(arm.antenna);
    param.band = arm.band;
    ctrl = '0;
    ctrl.chip = 10'(arm.chip);
    ctrl.ms_in_bit = 5'(arm.ms_in_bit);
    ctrl.int_len = 5'(arm.int_len);
    ctrl.spacing = 3'(arm.spacing);
    ctrl.partial = 5'(arm.partial);
    ctrl.wipe = arm.wipe;
    ctrl.profile = 3'(arm.profile);
    rates.code_rate = arm.code_rate;
    rates.carr_rate = arm.carr_rate;
    code.epoch = arm.epoch;
    code.frac = arm.frac;
    words = '{param, arm.carr, rates, code, ctrl};
    foreach (words[w]) begin
      env.host.write_word(slot, w, words[w]);
      if (env.host.last_resp != RESP_OKAY) fail($sformatf("slot %0d word %0d write answered %0d", slot, w,
                                                          env.host.last_resp));
      model.write_word(slot, w, words[w]);
    end
    env.host.arm(slot, resp);
    predicted = model.arm(slot, env.axil.last_b_cycle);
    if (!predicted) fail($sformatf("slot %0d: the model refuses the arm", slot));
    if ((resp == RESP_OKAY) != predicted)
      fail($sformatf("slot %0d arm answered %0d, model %0d", slot, resp, predicted));
  endtask

  // Disable, so that bit synchronization sends its open batch, and wait for the status record
  task stop_slot(int unsigned slot);
    bit [1:0] resp;
    env.host.disable_slot(slot, resp);
    model.disable_slot(slot, env.axil.last_b_cycle);
    if (resp != RESP_OKAY) fail($sformatf("slot %0d disable answered %0d", slot, resp));
    env.wait_cycles(2 * ROUND_CYCLES + 200);
  endtask

  // Truth with an offset in carrier frequency (Hz) and code phase (chips)
  function lmk_track_arm_t offset_truth(int sat, int unsigned antenna, longint start_block, int unsigned int_len,
                                        real hz, real chips, int unsigned partial = 0);
    lmk_track_arm_t arm = from_truth(sat, antenna, start_block, int_len, partial);
    int unsigned d = (arm.band == BAND_GLO) ? 2 : 4;
    int unsigned length = (arm.band == BAND_GLO) ? GLO_CODE_LEN : GPS_CODE_LEN;
    arm.carr_rate += 32'(longint'($floor(hz * d / 40.0e6 * 4294967296.0 + 0.5)));
    set_position(arm, position(length, arm.epoch, arm.chip, arm.frac) +
                      longint'($floor(chips * 4294967296.0)));
    arm.ms_in_bit = int'(arm.epoch % 20);
    return arm;
  endfunction

  // The model's loop state after the last dump that the unit has surely finished by now
  function bit loop_trace(int unsigned slot, output lmk_loop_trace_t entry);
    bit found = 0;
    for (int t = model.loop.trace.size() - 1; t >= 0; t--) begin
      if (model.loop.trace[t].slot == slot && model.loop.trace[t].written + 8 < env.cycle()) begin
        entry = model.loop.trace[t];
        found = 1;
        break;
      end
    end
    return found;
  endfunction

  // Loop words of a slot against the model, read where no dump of the slot is near
  task check_loop_words(int unsigned slot, string where);
    lmk_loop_trace_t entry;
    bit [31:0] value[8];
    bit [1:0] resp;
    bit [31:0] expected_lock;
    longint unsigned next_dump = 0;
    for (int r = 0; r < model.expect_slot[slot].size(); r++)
      if (model.expect_slot[slot][r].cycle > env.cycle() && next_dump == 0) next_dump = model.expect_slot[slot][r].cycle;
    if (next_dump != 0 && next_dump < env.cycle() + 3000) env.wait_cycles(int'(next_dump - env.cycle()) + 16);
    model.advance(env.cycle());

    // The queue may hold the dumps of every slot ahead of this one
    for (int t = model.loop.trace.size() - 1; t >= 0; t--) begin
      if (model.loop.trace[t].slot != slot) continue;
      if (model.loop.trace[t].written + 8 >= env.cycle())
        env.wait_cycles(int'(model.loop.trace[t].written + 8 - env.cycle()) + 1);
      break;
    end
    if (!loop_trace(slot, entry)) begin
      fail($sformatf("%s: slot %0d has no dump in the loop model", where, slot));
      return;
    end
    for (int w = 0; w < 8; w++) begin
      env.host.read_loop_word(slot, w, value[w], resp);
      if (resp != RESP_OKAY) fail($sformatf("%s: slot %0d loop word %0d answered %0d", where, slot, w, resp));
    end
    expected_lock = {16'(entry.timer), 10'h0, 2'(entry.stage), 1'b0, entry.lost, entry.power_lock, entry.phase_lock};
    if ({value[0][31:16], value[0][5:4], value[0][2:0]} != {expected_lock[31:16], expected_lock[5:4], expected_lock[2:0]})
      fail($sformatf("%s: slot %0d LOOP_LOCK %h, model %h after the dump of epoch %0d", where, slot, value[0],
                     expected_lock, entry.epoch));
    if (value[1] != 32'(entry.cn0))
      fail($sformatf("%s: slot %0d LOOP_CN0 %0d, model %0d", where, slot, value[1], entry.cn0));
    if (value[2] != 32'(entry.eu) || value[3] != 32'(entry.df) || value[4] != 32'(entry.dd))
      fail($sformatf("%s: slot %0d discriminators %0d %0d %0d, model %0d %0d %0d", where, slot,
                     $signed(value[2]), $signed(value[3]), $signed(value[4]), entry.eu, entry.df, entry.dd));
    if (value[5] != 32'(entry.k))
      fail($sformatf("%s: slot %0d LOOP_AMB %0d, model %0d", where, slot, $signed(value[5]), entry.k));
    if (value[7] != 32'(model.loop.state[slot].refused))
      fail($sformatf("%s: slot %0d LOOP_REFUSED %0d, model %0d", where, slot, value[7], model.loop.state[slot].refused));
    $display("%s: %s slot %0d stage %0d phase lock %0d power lock %0d C/N0 %0.1f dB-Hz", name, where, slot,
             value[0][5:4], value[0][0], value[0][1], real'(value[1]) / 256.0);
  endtask

  // Loop words of the slots after each of their dumps, up to the given input sample
  task follow_loop_words(int slots[], longint unsigned until_strobe);
    int unsigned seen[NUM_SLOT];
    foreach (slots[k]) seen[slots[k]] = model.expect_slot[slots[k]].size();
    while (env.fe.strobes < until_strobe) begin
      env.wait_cycles(1000);
      model.advance(env.cycle());
      foreach (slots[k]) begin
        if (model.expect_slot[slots[k]].size() == seen[slots[k]]) continue;
        seen[slots[k]] = model.expect_slot[slots[k]].size();
        check_loop_words(slots[k], $sformatf("dump %0d", seen[slots[k]]));
      end
    end
  endtask

  task check_bsync_words(int unsigned slot, string where);
    bit [31:0] value;
    bit [1:0] resp;
    for (int w = 0; w < 4; w++) begin
      bit [31:0] expected = model.bsync.word(slot, w);
      env.host.read_bsync_word(slot, w, value, resp);
      if (resp != RESP_OKAY) fail($sformatf("%s: slot %0d bit-sync word %0d answered %0d", where, slot, w, resp));
      if (value != expected)
        fail($sformatf("%s: slot %0d bit-sync word %0d reads %h, model %h", where, slot, w, value, expected));
    end
  endtask

  // Every symbol's sign against the generator's data, with one polarity for the whole run
  function void check_symbols(lmk_model_rec observed[$], int unsigned slot, int sat, output int unsigned count);
    lmk_sat truth = env.gen.sats[sat];
    int agree = 0;
    int disagree = 0;
    count = 0;
    foreach (observed[o]) begin
      if (observed[o].kind != REC_SYMBOLS || observed[o].slot != slot) continue;
      for (int i = 0; i < int'(observed[o].aux); i++) begin
        int unsigned length = observed[o].word[1][7:0];
        longint epoch = longint'(32'(observed[o].word[0] - epoch_offset)) + longint'(i) * length;
        bit [7:0] value = observed[o].word[2 + i / 4][8 * (i % 4) +: 8];
        bit negative = value[7];
        bit data = truth.data_at(epoch);
        // The meander removal negates every second half, the time mark's as well
        if (truth.glonass && (epoch / 10) % 2 == 1) data = !data;
        count++;
        if (negative == data) agree++;
        else disagree++;
      end
    end
    if (agree > 0 && disagree > 0)
      fail($sformatf("slot %0d: %0d symbols match the generator's data and %0d do not", slot, agree, disagree));
    if (count == 0) fail($sformatf("slot %0d wrote no symbols", slot));
  endfunction

  // Frequency and transmission time at the TICs against the truth
  function void check_meas(lmk_model_rec observed[$], int unsigned slot, int sat, int unsigned antenna,
                           longint unsigned from_sample, real hz_bound, real time_bound,
                           output int unsigned checked);
    lmk_sat truth = env.gen.sats[sat];
    int unsigned d = truth.glonass ? 2 : 4;
    real mixer = truth.glonass ? 12.0e6 : -14.58e6;
    checked = 0;
    foreach (observed[o]) begin
      real t;
      real hz;
      real truth_hz;
      real error;
      if (observed[o].kind != REC_MEAS || observed[o].slot != slot || observed[o].sample_time < from_sample) continue;
      t = real'(observed[o].sample_time) / 40.0e6;
      hz = real'($signed(observed[o].word[5])) / 4294967296.0 * 40.0e6 / d;
      truth_hz = truth.carrier_hz() - 1590.0e6 - mixer + truth.doppler_at(t);
      error = lmk_meas::transmit_time(truth.glonass, observed[o].word) -
              lmk_meas::truth(env.gen, sat, antenna, observed[o].sample_time);
      checked++;
      $display("%s: slot %0d TIC %0d carrier %0.2f Hz off, transmission time %0.1f ns off", name, slot,
               observed[o].aux, hz - truth_hz, error * 1.0e9);
      if (hz - truth_hz > hz_bound || truth_hz - hz > hz_bound)
        fail($sformatf("slot %0d TIC %0d: carrier rate %0.2f Hz off the truth", slot, observed[o].aux, hz - truth_hz));
      if (error > time_bound || -error > time_bound)
        fail($sformatf("slot %0d TIC %0d: transmission time %0.1f ns off the truth", slot, observed[o].aux,
                       error * 1.0e9));
    end
  endfunction

endclass

class lmk_loop_tests;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "track_overrun_round_edge": track_overrun_round_edge(env, name);
      "loop_host_closed":         loop_host_closed(env, name, 60);
      "loop_host_closed_short":   loop_host_closed(env, name, 20);
      "loop_pull_in":             loop_pull_in(env, name, 300);
      "loop_pull_in_short":       loop_pull_in(env, name, 12);
      "loop_gps_bitsync":         loop_gps_bitsync(env, name, 200, 3, 2);
      "loop_gps_bitsync_short":   loop_gps_bitsync(env, name, 90, 1, 1);
      "loop_gps_bitsync_quick":   loop_gps_bitsync(env, name, 47, 1, 1, 1'b1);
      "loop_gps_bitsync_wrap":    loop_gps_bitsync(env, name, 46, 1, 1, 1'b1, 1'b1);
      "loop_glo_meander":         loop_glo_meander(env, name, 520, 1'b1);
      "loop_glo_meander_short":   loop_glo_meander(env, name, 90, 1'b0);
      "loop_glo_meander_quick":   loop_glo_meander(env, name, 35, 1'b0, 1'b1);
      "loop_rearm_queued":        loop_rearm_queued(env, name);
      "loop_commit_words":        loop_commit_words(env, name);
      "loop_low_cn0":             loop_low_cn0(env, name, 100);
      "loop_low_cn0_short":       loop_low_cn0(env, name, 20);
      "loop_signal_loss_1ms":     loop_signal_loss(env, name, 1, 1'b0);
      "loop_signal_loss_20ms":    loop_signal_loss(env, name, 20, 1'b0);
      "loop_signal_loss_1ms_full":  loop_signal_loss(env, name, 1, 1'b1);
      "loop_signal_loss_20ms_full": loop_signal_loss(env, name, 20, 1'b1);
      default: found = 1'b0;
    endcase
  endtask

  // OVERRUN ON THE FIRST CYCLE OF A WAITING ROUND
  // Three strobe bursts move a GLONASS completion onto the first cycle of the round that was begun
  // for the block before it. The rings take their newest block on that cycle, so the waiting block
  // is never replayed and counts as an overrun. The completions after it keep landing on first
  // cycles, but each of those rounds' blocks was taken by the round before, so none of them counts.
  // Simulated duration about 7 ms.
  static task track_overrun_round_edge(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    int slots[4] = '{2, 15, 26, 39};
    lmk_track_arm_t arms[4];
    longint glo_start;
    longint gps_start;
    longint unsigned read_cycle;
    longint unsigned edge_cycle = 0;
    bit [31:0] value;
    bit [31:0] irq_status;
    bit [31:0] irq_lines;
    bit irq_line;
    int unsigned expected;
    int unsigned seen;
    bit edge_planned = 0;

    void'(bench.add_glo(-4, 120.0, 1500.0));
    void'(bench.add_gps(11, 640.0, -700.0));
    env.max_cycles = 1_500_000;
    bench.setup();
    bench.counted_errors[int'(ERR_RING_OVERRUN)] = 0;
    env.host.write(R_IRQ_STATUS, 32'h7FFF);
    env.host.write(R_IRQ_ENABLE, 32'(1) << lmk_reg_pkg::IRQ_OVERRUN_LSB);
    glo_start = bench.block_ahead(BAND_GLO, 12);
    gps_start = bench.block_ahead(BAND_GPS, 6);
    foreach (slots[k]) begin
      arms[k] = bench.from_truth(k % 2, k, (k % 2) ? gps_start : glo_start, 1 + k % 2);
      bench.arm_slot(slots[k], arms[k]);
    end
    $display("%s: slots armed on cycle %0d for GLONASS block %0d and GPS block %0d", name, env.cycle(),
             glo_start, gps_start);
    while (env.fe.strobes < glo_start * 128 + 3 * 40_000) env.wait_cycles(1000);

    // BURSTS
    // After each completion the next one is pulled forward by at most 120 cycles, which keeps
    // every burst inside one block interval and passes over no block until the last.
    seen = bench.model.glo_done.size();
    for (int stage = 0; stage < 6 && !edge_planned; stage++) begin
      longint unsigned done;
      longint unsigned taker;
      longint gain;
      while (bench.model.glo_done.size() == seen) env.wait_cycles(1);
      seen = bench.model.glo_done.size();
      done = bench.model.glo_done[$].cycle;
      taker = bench.model.rounds[$].start;
      gain = longint'(done) + ROUND_CYCLES - longint'(taker);
      $display("%s: completion on cycle %0d waits for the round of cycle %0d, gain %0d wanted", name,
               done, taker, gain);
      if (gain <= 0 || gain >= ROUND_CYCLES) begin
        bench.fail($sformatf("completion on cycle %0d against a round on cycle %0d", done, taker));
        break;
      end
      if (gain <= 120) begin
        env.fe.stick(int'(gain) + 1);
        edge_planned = 1;
        edge_cycle = taker;
      end else env.fe.stick(121);
      env.wait_cycles(130);
    end
    while (bench.model.glo_done.size() == seen) env.wait_cycles(1);
    if (!edge_planned || bench.model.glo_done[$].cycle != edge_cycle)
      bench.fail($sformatf("no completion on the first cycle of a waiting round (planned %0d, cycle %0d, last completion %0d)",
                           edge_planned, edge_cycle, bench.model.glo_done[$].cycle));

    // Four milliseconds at the nominal strobe, every completion on the first cycle of its round
    while (bench.model.glo_done.size() < seen + 4 * 312) env.wait_cycles(1000);
    bench.read_overrun_state(value, irq_status, irq_lines, irq_line, read_cycle);
    expected = bench.model.overruns_before(read_cycle);
    $display("%s: RING_OVERRUNS %0d on cycle %0d, model %0d; %0d rounds queued", name, value,
             read_cycle, expected, bench.model.waits);
    if (expected != 1) bench.fail($sformatf("the model counts %0d overruns, the case makes one", expected));
    if (value != expected)
      bench.fail($sformatf("RING_OVERRUNS %0d after a completion on the first cycle of the round begun for the waiting block, model %0d (tracking path, rounds and phases)",
                           value, expected));
    if (irq_status[lmk_reg_pkg::IRQ_OVERRUN_LSB] != (expected > 0) || irq_lines[3] != (expected > 0))
      bench.fail($sformatf("IRQ_STATUS %h IRQ_LINES %h, model %0d overruns", irq_status, irq_lines,
                           expected));
    bench.finish(observed);

    if (bench.counted_errors[int'(ERR_RING_OVERRUN)] != bench.model.overruns)
      bench.fail($sformatf("overrun error records stand for %0d overruns, model %0d",
                           bench.counted_errors[int'(ERR_RING_OVERRUN)], bench.model.overruns));
    foreach (slots[k]) begin
      $display("%s: slot %0d wrote %0d dumps, the model predicts %0d records", name, slots[k],
               bench.count_dumps(observed, slots[k]), bench.model.expect_slot[slots[k]].size());
      if (arms[k].band == BAND_GLO && bench.model.skip_samples[slots[k]].size() != 1)
        bench.fail($sformatf("GLONASS slot %0d skips %0d times in the model, expected once", slots[k],
                             bench.model.skip_samples[slots[k]].size()));
    end
    $display("%s: %0d overruns in the model, %0d in error records, %0d skips", name,
             bench.model.overruns, bench.counted_errors[int'(ERR_RING_OVERRUN)], bench.model.skips);
  endtask

  // HARDWARE LOOP PULL-IN
  // A GPS and a GLONASS slot on hardware loops with the pull-in profile start 100 Hz and 0.25 chip
  // off the truth. Every rate commit of the loops is predicted by the model, so the dumps stay
  // bit-exact, and the loop words must match the model. In a run of 200 ms or more both slots must
  // end with phase and power lock, and the TIC 8 ms before the end must find the carrier within
  // 5 Hz and the transmission time within 100 ns of the truth. Simulated duration is the given
  // length.
  static task loop_pull_in(lmk_env env, string name, int unsigned length_ms);
    lmk_loop_bench bench = new(env, name);
    lmk_model_rec observed[$];
    int slots[2] = '{3, 40};
    int unsigned antennas[2] = '{0, 3};
    longint starts[2];
    longint unsigned first_sample;
    longint unsigned tic;
    int unsigned checked;

    void'(bench.add_gps(20, 512.0, 2200.0));
    void'(bench.add_glo(-5, 300.0, 1400.0));
    env.max_cycles = 64'(length_ms + 6) * 80_000;
    bench.setup();
    bench.standard_profiles();
    starts = '{bench.block_ahead(BAND_GPS, 8), bench.block_ahead(BAND_GLO, 16)};
    foreach (slots[k]) begin
      lmk_track_arm_t arm = bench.offset_truth(k, antennas[k], starts[k], 1, 100.0, 0.25);
      bench.arm_owned(slots[k], arm, 1'b1, 1'b0);
    end
    first_sample = starts[1] * 128;
    tic = 4 * ((first_sample + 64'(length_ms - 8) * 40_000) / 4);
    bench.periodic_tic(tic, 40_000, 1);

    // The short run reads the loop words after every dump, where a difference first shows
    if (length_ms < 200) bench.follow_loop_words(slots, tic - 20_000);

    // One TIC only, so the periodic source stops before its second
    while (env.fe.strobes < tic + 1000) env.wait_cycles(500);
    env.host.write(R_TIC_CTRL, 32'h0);
    if (length_ms < 200) bench.follow_loop_words(slots, first_sample + 64'(length_ms) * 40_000 - 20_000);
    while (env.fe.strobes < first_sample + 64'(length_ms) * 40_000) env.wait_cycles(2000);
    foreach (slots[k]) bench.check_loop_words(slots[k], "end of run");
    bench.finish(observed);
    if ($test$plusargs("DEBUG_LOOP"))
      foreach (bench.model.loop.trace[t]) begin
        lmk_loop_trace_t entry = bench.model.loop.trace[t];
        $display("loop slot %0d epoch %0d stage %0d carr %0d code %h step %0d eU %0d DF %0d DD %0d C/N0 %0d lock %0d%0d pulled in %0d",
                 entry.slot, entry.epoch, entry.stage, $signed(entry.carr_rate), entry.code_rate, entry.step,
                 entry.eu, entry.df, entry.dd, entry.cn0, entry.phase_lock, entry.power_lock, entry.pulled_in);
      end
    foreach (slots[k]) begin
      lmk_loop_trace_t entry;
      if (!bench.loop_trace(slots[k], entry) || length_ms < 200) continue;
      if (!entry.phase_lock || !entry.power_lock)
        bench.fail($sformatf("slot %0d not locked after %0d ms in the model (phase %0d, power %0d, C/N0 %0.1f)",
                             slots[k], length_ms, entry.phase_lock, entry.power_lock, real'(entry.cn0) / 256.0));
      bench.check_meas(observed, slots[k], k, antennas[k], 0, 5.0, 100.0e-9, checked);
      if (checked == 0) bench.fail($sformatf("slot %0d latched at no TIC", slots[k]));
    end
  endtask

  // GPS BIT SYNC AND THE TRACKING MODE
  // A GPS slot on hardware loops and with bit synchronization owning its mode channel finds the bit
  // edge from its 1 ms prompts, switches itself to 20 ms in the dynamic profile at a bit edge, and
  // sends its symbols. The edge must sit where the generator puts it, the dumps after the switch
  // must be 20 ms apart in profile 1, and every symbol must carry the generator's data bit.
  // The quick run starts the slot four epochs before a bit edge at which the data changes, so that
  // one count declares the edge and the slot switches one bit later. The wrap run does the same
  // with the epoch count armed 12 below 2^32, so that the mode commit's target lies past the wrap
  // and the bit grid of the counts moves by 4 there. Simulated duration is the given length.
  static task loop_gps_bitsync(lmk_env env, string name, int unsigned length_ms, int unsigned threshold,
                               int unsigned margin, bit quick = 1'b0, bit wrap = 1'b0);
    lmk_loop_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_rec dumps[$];
    lmk_loop_coeffs long_profile = new(8.0, 3, 1.0, 0.5, 20);
    lmk_sat sat;
    int unsigned slot = 17;
    longint start;
    int unsigned count;
    int unsigned long_dumps = 0;
    bit [31:0] word0;
    bit [1:0] resp;

    sat = bench.add_gps(9, 700.0, -1500.0);
    env.max_cycles = 64'(length_ms + 6) * 80_000;
    bench.setup();
    bench.standard_profiles();
    bench.profile(2, 32'h0F, long_profile, 16'd7680, 16'd200);
    bench.bsync(1'b1, 20, 2, threshold, margin, 16, 4, 2);
    start = bench.block_ahead(BAND_GPS, 8);
    if (quick) quick_start(bench, sat, start, 1, 16);
    begin
      lmk_track_arm_t arm = bench.offset_truth(0, 1, start, 1, 10.0, 0.05);
      if (wrap) bench.epoch_offset = 32'hFFFF_FFF4 - arm.epoch;
      arm.epoch += bench.epoch_offset;
      bench.arm_owned(slot, arm, 1'b1, 1'b1);
    end
    while (env.fe.strobes < start * 256 + 64'(length_ms) * 40_000) env.wait_cycles(2000);
    bench.check_bsync_words(slot, "end of run");
    bench.check_loop_words(slot, "end of run");
    env.host.read_bsync_word(slot, 0, word0, resp);
    bench.stop_slot(slot);
    bench.finish(observed);

    if (word0[1:0] != 2'd3) bench.fail($sformatf("slot %0d not synchronized (BSYNC word 0 %h)", slot, word0));
    if (word0[20:16] != 5'd0)
      bench.fail($sformatf("slot %0d bit edge at ms-in-bit %0d, the generator's is 0", slot, word0[20:16]));
    if (word0[6:4] != 3'd3) bench.fail($sformatf("slot %0d commit state %0d, expected DONE", slot, word0[6:4]));
    lmk_track_bench::dumps_of(observed, slot, dumps);
    for (int i = 1; i < dumps.size(); i++) begin
      if (dumps[i].flags[DUMP_F_PROFILE_LO +: PROFILE_W] != 3'd2) continue;
      long_dumps++;
      if (dumps[i].aux - dumps[i-1].aux != 16'd20 || 16'(dumps[i].aux - bench.epoch_offset[15:0]) % 20 != 0)
        bench.fail($sformatf("slot %0d dump at epoch %0d after epoch %0d in the 20 ms mode", slot, dumps[i].aux,
                             dumps[i-1].aux));
    end
    if (long_dumps == 0) bench.fail($sformatf("slot %0d never dumped in the 20 ms mode", slot));
    bench.check_symbols(observed, slot, 0, count);
    if (wrap) begin
      bit crossed = 0;
      for (int i = 1; i < dumps.size(); i++) if (dumps[i].aux < dumps[i-1].aux) crossed = 1;
      if (!crossed) bench.fail("no dump of the slot crossed the epoch wrap");
      if (bench.model.bsync.sync_epoch[slot] < 32'hFFFF_FFE0)
        bench.fail($sformatf("sync declared at epoch %0d, not before the wrap", bench.model.bsync.sync_epoch[slot]));
    end
    $display("%s: %0d dumps of 20 ms, %0d symbols", name, long_dumps, count);
  endtask

  // Moves the satellite by whole code periods, so that the slot starts at the given ms-in-bit, and
  // for GPS picks a data seed whose bit changes at the next edge. The model takes the samples as
  // sent, so a change before the arm needs nothing else.
  static function void quick_start(lmk_loop_bench bench, lmk_sat sat, longint start, int unsigned antenna,
                                   int unsigned ms_in_bit);
    lmk_track_arm_t arm = bench.offset_truth(0, antenna, start, 1, 0.0, 0.0);
    longint bit_index;
    sat.code_chips += real'(sat.code_len()) * real'((ms_in_bit + 20 - arm.epoch % 20) % 20);
    arm = bench.offset_truth(0, antenna, start, 1, 0.0, 0.0);
    if (arm.epoch % 20 != ms_in_bit)
      bench.fail($sformatf("start epoch %0d, the quick run needs ms-in-bit %0d", arm.epoch, ms_in_bit));
    if (sat.glonass) return;
    bit_index = longint'(arm.epoch) / 20;
    while (lmk_sat::hash_bit(sat.data_seed, bit_index) == lmk_sat::hash_bit(sat.data_seed, bit_index + 1))
      sat.data_seed++;
    $display("%s: start at epoch %0d, data seed %0d", bench.name, arm.epoch, sat.data_seed);
  endfunction

  // GLONASS MEANDER, BIT EDGE AND TIME MARK
  // A GLONASS slot starts 200 ms before the time mark of its string. Bit synchronization finds the
  // meander edge and the bit edge, switches the slot to 20 ms with the partial at 10 ms and the
  // meander wipe (DR-7), and, in the full run, finds the time mark on the thesis's bits. Symbols
  // must carry the generator's data and the mark. The quick run starts the slot three epochs
  // before mid-bit, so that the first sign change, the meander's, declares both edges at once.
  // Simulated duration is the given length.
  static task loop_glo_meander(lmk_env env, string name, int unsigned length_ms, bit expect_mark,
                               bit quick = 1'b0);
    lmk_loop_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_rec dumps[$];
    lmk_loop_coeffs long_profile = new(8.0, 3, 1.0, 0.5, 20);
    lmk_sat sat;
    int unsigned slot = 22;
    longint start;
    int unsigned count;
    int unsigned long_dumps = 0;
    bit [31:0] word0;
    bit [31:0] word3;
    bit [1:0] resp;

    for (int i = 0; i < 30; i++)
      if (lmk_codes::time_mark(i) != lmk_codes::time_mark_lfsr(i))
        bench.fail($sformatf("time-mark bit %0d of the thesis differs from 1 + x^3 + x^5", i));
    sat = bench.add_glo(1, 1500.0 * 511.0 + 37.5, 900.0);
    env.max_cycles = 64'(length_ms + 6) * 80_000;
    bench.setup();
    bench.standard_profiles();
    bench.profile(2, 32'h0F, long_profile, 16'd7680, 16'd200);
    if (quick) bench.bsync(1'b1, 20, 2, 16, 4, 1, 1, 2);
    else bench.bsync(1'b1, 20, 2, 16, 4, 2, 1, 2);
    start = bench.block_ahead(BAND_GLO, 16);
    if (quick) quick_start(bench, sat, start, 2, 7);
    bench.arm_owned(slot, bench.offset_truth(0, 2, start, 1, -10.0, 0.05), 1'b1, 1'b1);
    while (env.fe.strobes < start * 128 + 64'(length_ms) * 40_000) env.wait_cycles(2000);
    bench.check_bsync_words(slot, "end of run");
    bench.check_loop_words(slot, "end of run");
    env.host.read_bsync_word(slot, 0, word0, resp);
    env.host.read_bsync_word(slot, 3, word3, resp);
    bench.stop_slot(slot);
    bench.finish(observed);

    if (word0[1:0] != 2'd3) bench.fail($sformatf("slot %0d not synchronized (BSYNC word 0 %h)", slot, word0));
    if (word0[20:16] != 5'd0 || word0[27:24] != 4'd0)
      bench.fail($sformatf("slot %0d bit edge %0d and meander edge %0d, the generator's are 0 and 0", slot,
                           word0[20:16], word0[27:24]));
    lmk_track_bench::dumps_of(observed, slot, dumps);
    for (int i = 1; i < dumps.size(); i++) begin
      if (dumps[i].flags[DUMP_F_PROFILE_LO +: PROFILE_W] != 3'd2) continue;
      long_dumps++;
      if (dumps[i].aux - dumps[i-1].aux != 16'd20 || !dumps[i].flags[DUMP_F_PARTIAL])
        bench.fail($sformatf("slot %0d dump at epoch %0d after %0d, partial flag %0d, in the 20 ms mode", slot,
                             dumps[i].aux, dumps[i-1].aux, dumps[i].flags[DUMP_F_PARTIAL]));
    end
    if (long_dumps == 0) bench.fail($sformatf("slot %0d never dumped in the 20 ms mode", slot));
    bench.check_symbols(observed, slot, 0, count);
    if (expect_mark && word3[15:0] == 0) bench.fail($sformatf("slot %0d found no time mark", slot));
    $display("%s: %0d dumps of 20 ms, %0d symbols, %0d time marks", name, long_dumps, count, word3[15:0]);
  endtask

  // RE-ARM WHILE OLD DUMPS ARE QUEUED (R2-2)
  // Twenty-four slots at 1 ms on hardware loops track one GPS satellite, so all of them dump in the
  // same round and the last one, slot 46, waits behind 23 others in the loop queue, about 1,700
  // cycles. Slot 46 is disabled right after its dump and armed again on a GLONASS satellite at
  // once, so its old dump and commit are still in the loops when the new generation starts. The
  // model predicts which old commits the scheduler refuses, and the new generation must start from
  // its own arm. Simulated duration about 7 ms.
  static task loop_rearm_queued(lmk_env env, string name);
    lmk_loop_bench bench = new(env, name);
    lmk_model_rec observed[$];
    int unsigned target = 23;
    longint gps_start;
    longint glo_start;
    bit [1:0] resp;

    for (int k = 0; k < 3; k++) void'(bench.add_gps(2 + 5 * k, 100.0 + 200.0 * k, -1000.0 + 900.0 * k));
    for (int k = 0; k < 3; k++) void'(bench.add_glo(-4 + 3 * k, 50.0 + 80.0 * k, 1200.0 - 700.0 * k));
    env.max_cycles = 1_500_000;
    bench.setup();
    bench.standard_profiles();
    gps_start = bench.block_ahead(BAND_GPS, 16);
    glo_start = bench.block_ahead(BAND_GLO, 32);
    for (int s = 0; s < 24; s++)
      bench.arm_owned(2 * s, bench.offset_truth(0, s % 4, gps_start, 1, 5.0, 0.02), 1'b1, 1'b0);
    while (env.fe.strobes < glo_start * 128 + 3 * 40_000) env.wait_cycles(1000);

    // Disable right after one of the slot's dumps, which then waits behind a dozen others, and arm
    // again as soon as the slot is idle
    bench.model.advance(env.cycle());
    begin
      int known = bench.model.expect_slot[2 * target].size();
      longint unsigned next_dump;
      while (bench.model.expect_slot[2 * target].size() == known) begin
        env.wait_cycles(32);
        bench.model.advance(env.cycle());
      end
      next_dump = bench.model.expect_slot[2 * target][$].cycle;
      if (next_dump > env.cycle()) env.wait_cycles(int'(next_dump - env.cycle()) + 4);
    end
    env.host.disable_slot(2 * target, resp);
    bench.model.disable_slot(2 * target, env.axil.last_b_cycle);
    do begin
      bit [31:0] status;
      env.wait_cycles(64);
      bench.model.advance(env.cycle());
      env.host.read(env.host.slot_addr(2 * target, 32'(R_SLOT_STATUS)), status);
    end while (bench.model.slots[2 * target].state != SLOT_IDLE);
    env.wait_cycles(ROUND_CYCLES);
    bench.arm_owned(2 * target, bench.offset_truth(3, 1, bench.block_ahead(BAND_GLO, 3), 1, 0.0, 0.0), 1'b1, 1'b0);
    $display("%s: slot %0d armed again on cycle %0d", name, 2 * target, env.cycle());
    while (env.fe.strobes < glo_start * 128 + 7 * 40_000) env.wait_cycles(1000);
    bench.check_loop_words(2 * target, "after the re-arm");
    bench.finish(observed);
    if (bench.model.hw_refused == 0)
      bench.fail("the model refuses no commit of the old generation, so the case was not reached");
    foreach (observed[o])
      if (observed[o].kind == REC_ERROR) $display("%s: error record code %0d count %0d", name, observed[o].aux,
                                                  observed[o].word[0]);
    $display("%s: the model refuses %0d hardware commits", name, bench.model.hw_refused);
  endtask

  // DR-8: 1 MS AT 35 DB-HZ
  // A GPS slot at 1 ms and 35 dB-Hz runs on a third-order profile for 1 ms with the ambiguity
  // count on. The satellite faces the slot's antenna, which then passes the full 35 dB-Hz. The
  // count must stay at zero because the integration is shorter than 4 ms, and at every TIC the
  // slot must hold its carrier rate within 25 Hz and its transmission time within 300 ns of the
  // truth. Simulated duration is the given length.
  static task loop_low_cn0(lmk_env env, string name, int unsigned length_ms);
    lmk_loop_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_loop_coeffs short_profile = new(15.0, 3, 8.0, 2.0, 1);
    lmk_sat sat;
    int unsigned slot = 9;
    longint start;
    longint unsigned tic;
    int unsigned tics;
    int unsigned checked;

    sat = bench.add_gps(4, 222.0, 600.0);
    sat.cn0 = 35.0;
    sat.azimuth = 0.0;
    env.max_cycles = 64'(length_ms + 6) * 80_000;
    bench.setup();
    bench.standard_profiles();
    bench.profile(3, 32'h0F, short_profile, 16'd7680, 16'd50);
    start = bench.block_ahead(BAND_GPS, 8);
    begin
      lmk_track_arm_t arm = bench.offset_truth(0, 0, start, 1, 0.0, 0.0);
      arm.profile = 3;
      bench.arm_owned(slot, arm, 1'b1, 1'b0);
    end
    tic = 4 * ((start * 256 + 10 * 40_000) / 4);
    tics = (length_ms - 12) / 5 + 1;
    bench.periodic_tic(tic, 200_000, tics);
    while (env.fe.strobes < tic + 64'(tics - 1) * 200_000 + 1000) env.wait_cycles(1000);
    env.host.write(R_TIC_CTRL, 32'h0);
    while (env.fe.strobes < start * 256 + 64'(length_ms) * 40_000) env.wait_cycles(2000);
    bench.check_loop_words(slot, "end of run");
    bench.finish(observed);
    foreach (bench.model.loop.trace[t])
      if (bench.model.loop.trace[t].slot == slot && bench.model.loop.trace[t].k != 0)
        bench.fail($sformatf("slot %0d ambiguity count %0d after the dump of epoch %0d at 1 ms", slot,
                             bench.model.loop.trace[t].k, bench.model.loop.trace[t].epoch));
    bench.check_meas(observed, slot, 0, 0, 0, 25.0, 300.0e-9, checked);
  endtask

  // LOSS OF THE SIGNAL UNDER A LOCKED SLOT
  // A GPS slot on the hardware loops locks at 45 dB-Hz with the worked LOCK THRESHOLD of 26 dB-Hz,
  // and then the satellite's signal is switched off. The satellite faces the slot's antenna, which
  // then passes the full 45 dB-Hz. At 1 ms the slot runs a pull-in profile. At 20 ms it is armed
  // into a 20 ms profile with the partial on the bit edge, so the split-bit combining keeps every
  // bit's energy. Every record is compared with the model, and so are the loop words after every
  // dump from the switch on. The words must also follow the loss rules by themselves: the timer
  // adds the length of every dump without lock, and the lost flag, the sticky LOST bit and
  // interrupt bit LOCK rise on the dump at which it reaches LOSS_TIME. Each lock flag must clear by
  // the dump that ends 100 ms plus two integrations after the switch, the slot must not count as
  // locked on any later dump, and the lost flag must rise by LOSS_TIME plus that. The short run
  // sets LOSS_TIME to one integration at the switch and ends two dumps after the lost flag, and
  // the full run sets it to 100 ms and watches the slot for 300 ms after the switch. Simulated
  // duration about 70 ms at 1 ms and 180 ms at 20 ms, and about 350 ms and 500 ms in the full
  // runs.
  static task loop_signal_loss(lmk_env env, string name, int unsigned int_len, bit full);
    lmk_loop_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_loop_coeffs pull_in = new(15.0, 2, 10.0, 4.0, 1);
    lmk_loop_coeffs long_profile = new(8.0, 3, 1.0, 0.5, 20);
    lmk_sat sat;
    lmk_track_arm_t arm;
    int unsigned slot = 11;
    int unsigned profile_index = (int_len == 1) ? 3 : 4;
    int unsigned settle_dumps = (int_len == 1) ? 30 : 4;
    int unsigned loss_time = full ? 100 : int_len;
    int unsigned threshold = 6656;
    int unsigned bound_ms = 100 + 2 * int_len;  // flags clear by then after the switch
    int unsigned run_ms;
    int unsigned watch_ms = full ? 300 : 0;
    longint start;
    longint unsigned off_cycle = 0;
    real phase_clear_ms = -1.0;
    real power_clear_ms = -1.0;
    real lost_ms = -1.0;
    int unsigned set_again = 0;
    longint unsigned limit;
    bit [31:0] previous;
    bit [31:0] previous_epoch;
    int unsigned dumps_seen;
    int unsigned dumps_after = 0;
    int unsigned dumps_printed = 0;
    int unsigned pulses;

    sat = bench.add_gps(6, 400.0, 1300.0);
    sat.cn0 = 45.0;
    sat.azimuth = 0.0;
    if (full) run_ms = (int_len == 1) ? 400 : 900;
    else run_ms = (int_len == 1) ? 120 : 400;
    env.max_cycles = 64'(run_ms + 10) * 80_000;
    bench.setup();
    bench.standard_profiles();
    bench.profile(3, 32'h0A, pull_in, 16'(threshold), 16'd100);
    bench.profile(4, 32'h0F, long_profile, 16'(threshold), 16'd500);
    start = bench.block_ahead(BAND_GPS, 8);
    arm = bench.offset_truth(0, 0, start, int_len, (int_len == 1) ? 5.0 : 0.0, (int_len == 1) ? 0.02 : 0.0);
    // The first integration starts on the first epoch after the start block
    if (int_len == 20) arm.partial = (20 - (arm.epoch + 1) % 20) % 20;
    arm.profile = profile_index;
    bench.arm_owned(slot, arm, 1'b1, 1'b0);
    $display("%s: slot %0d armed at epoch %0d, integration %0d ms, partial %0d", name, slot, arm.epoch, int_len,
             arm.partial);

    // LOCK
    limit = start * 256 + 64'(run_ms / 2) * 40_000;
    forever begin
      lmk_loop_trace_t entry;
      int unsigned dumps = 0;
      env.wait_cycles(4000);
      bench.model.advance(env.cycle());
      foreach (bench.model.loop.trace[t]) if (bench.model.loop.trace[t].slot == slot) dumps++;
      if (dumps != dumps_printed && bench.loop_trace(slot, entry)) begin
        lmk_loop_state_t state = bench.model.loop.state[slot];
        dumps_printed = dumps;
        $display("%s: dump %0d epoch %0d stage %0d eU %0d DF %0d DD %0d C/N0 %0.1f lock %0d%0d PH %0d G %0d PC %0d PD %0d AP %0d AV %0d V %0d",
                 name, dumps, entry.epoch, entry.stage, entry.eu, entry.df, entry.dd, real'(entry.cn0) / 256.0,
                 entry.phase_lock, entry.power_lock, state.ph, state.g, state.pc, state.pd, state.ap, state.av, state.v);
      end
      if (dumps >= settle_dumps && bench.loop_trace(slot, entry) && entry.phase_lock && entry.power_lock &&
          entry.stage == LOOP_TRACK)
        break;
      if (env.fe.strobes > limit) begin
        bench.fail($sformatf("slot %0d not locked at %0d ms in the model after %0d dumps", slot, int_len, dumps));
        bench.finish(observed);
        return;
      end
    end
    bench.check_loop_words(slot, "lock");
    begin
      lmk_loop_trace_t entry;
      bit [1:0] resp;
      env.host.read_loop_word(slot, 0, previous, resp);
      void'(bench.loop_trace(slot, entry));
      previous_epoch = entry.epoch;
      if (int_len == 1) bench.profile(3, 32'h0A, pull_in, 16'(threshold), 16'(loss_time));
      else bench.profile(4, 32'h0F, long_profile, 16'(threshold), 16'(loss_time));
      $display("%s: locked with C/N0 %0.1f dB-Hz, threshold %0.1f dB-Hz, LOSS_TIME %0d ms", name,
               real'(entry.cn0) / 256.0, real'(threshold) / 256.0, loss_time);
    end

    // SWITCH OFF
    // A loss during the pull-in leaves the sticky bit and the interrupt set, so both are cleared
    env.host.write(env.host.slot_addr(slot, 32'(lmk_reg_pkg::ADDR_SLOT_LOOP)), 32'h8);
    bench.model.loop.state[slot].lost_sticky = 0;
    env.host.write(R_IRQ_STATUS, 32'h1 << lmk_reg_pkg::IRQ_LOCK_LSB);
    pulses = bench.model.loop.lock_lost_pulses;
    sat.cn0 = -200.0;
    off_cycle = env.cycle();
    $display("%s: signal off at input sample %0d, cycle %0d", name, env.fe.strobes, off_cycle);
    bench.model.advance(env.cycle());
    dumps_seen = bench.model.expect_slot[slot].size();
    limit = start * 256 + 64'(run_ms) * 40_000;
    while (env.fe.strobes < limit && dumps_after < 2) begin
      lmk_loop_trace_t entry;
      bit [31:0] value;
      bit [31:0] irq;
      bit [1:0] resp;
      bit locked;
      int unsigned n;
      real ended_ms;  // end of the dump's integration after the switch
      env.wait_cycles(1000);
      bench.model.advance(env.cycle());
      if (bench.model.expect_slot[slot].size() == dumps_seen) continue;
      dumps_seen = bench.model.expect_slot[slot].size();
      bench.check_loop_words(slot, "after the switch");
      env.host.read_loop_word(slot, 0, value, resp);
      env.host.read(R_IRQ_STATUS, irq);
      void'(bench.loop_trace(slot, entry));
      locked = value[0] && value[1];
      n = entry.epoch - previous_epoch;
      ended_ms = real'(longint'(entry.cycle) - longint'(off_cycle)) / 80_000.0;

      // LOSS RULES
      if (locked && (value[31:16] != 0 || value[2]))
        bench.fail($sformatf("dump of epoch %0d: locked with timer %0d and lost %0d", entry.epoch, value[31:16],
                             value[2]));
      if (!locked && 32'(value[31:16]) != ((previous[31:16] + n > 65535) ? 65535 : previous[31:16] + n))
        bench.fail($sformatf("dump of epoch %0d, %0d ms after the last: timer %0d after %0d", entry.epoch, n,
                             value[31:16], previous[31:16]));
      if (!locked && value[2] != (previous[2] || value[31:16] >= loss_time))
        bench.fail($sformatf("dump of epoch %0d: lost %0d with timer %0d against LOSS_TIME %0d", entry.epoch,
                             value[2], value[31:16], loss_time));
      if (value[2] && !value[3])
        bench.fail($sformatf("dump of epoch %0d: lost without the sticky LOST bit", entry.epoch));
      if (irq[lmk_reg_pkg::IRQ_LOCK_LSB] != value[3])
        bench.fail($sformatf("dump of epoch %0d: interrupt bit LOCK %0d with sticky LOST %0d", entry.epoch,
                             irq[lmk_reg_pkg::IRQ_LOCK_LSB], value[3]));

      // BOUND ON THE LOSS
      if ((value[0] && phase_clear_ms >= 0.0) || (value[1] && power_clear_ms >= 0.0)) set_again++;
      if (!value[0] && phase_clear_ms < 0.0) begin
        phase_clear_ms = ended_ms;
        $display("%s: phase lock clear on the dump of epoch %0d, which ends %0.1f ms after the switch", name,
                 entry.epoch, ended_ms);
      end
      if (!value[1] && power_clear_ms < 0.0) begin
        power_clear_ms = ended_ms;
        $display("%s: power lock clear on the dump of epoch %0d, which ends %0.1f ms after the switch, C/N0 %0.1f dB-Hz",
                 name, entry.epoch, ended_ms, real'(entry.cn0) / 256.0);
      end
      if (locked && ended_ms >= real'(bound_ms))
        bench.fail($sformatf("dump of epoch %0d, which ends %0.1f ms after the switch: locked again", entry.epoch,
                             ended_ms));
      if (value[2] && lost_ms < 0.0) begin
        lost_ms = ended_ms;
        $display("%s: loss declared on the dump of epoch %0d, which ends %0.1f ms after the switch, phase lock %0d power lock %0d",
                 name, entry.epoch, ended_ms, value[0], value[1]);
      end
      if (lost_ms >= 0.0 && phase_clear_ms >= 0.0 && power_clear_ms >= 0.0 && ended_ms >= real'(watch_ms))
        dumps_after++;
      previous = value;
      previous_epoch = entry.epoch;
    end
    if (phase_clear_ms < 0.0 || phase_clear_ms > real'(bound_ms))
      bench.fail($sformatf("phase lock clear %0.1f ms after the switch, bound %0d ms", phase_clear_ms, bound_ms));
    if (power_clear_ms < 0.0 || power_clear_ms > real'(bound_ms))
      bench.fail($sformatf("power lock clear %0.1f ms after the switch, bound %0d ms", power_clear_ms, bound_ms));
    if (lost_ms < 0.0 || lost_ms > real'(loss_time + bound_ms))
      bench.fail($sformatf("lost flag %0.1f ms after the switch, bound LOSS_TIME plus %0d ms, %0d ms", lost_ms, bound_ms,
                           loss_time + bound_ms));
    if (bench.model.loop.lock_lost_pulses != pulses + 1)
      bench.fail($sformatf("the model pulses lock loss %0d times after the switch",
                           bench.model.loop.lock_lost_pulses - pulses));
    $display("%s: flags clear %0.1f and %0.1f ms and lost flag %0.1f ms after the switch (bounds %0d and %0d ms), %0d dumps set a flag again",
             name, phase_clear_ms, power_clear_ms, lost_ms, bound_ms, loss_time + bound_ms, set_again);
    bench.finish(observed);
  endtask

  // HARDWARE COMMITS IN THE SHADOW WORDS
  // A GPS and a GLONASS slot on hardware loops start 100 Hz and 0.25 chip off. After every dump the
  // host reads the GPS slot's RATE_A and RATE_B words, which hold the loops' last commit, and
  // compares them with the model's commit of the same target. This shows a loop difference in the
  // commit itself, before it spreads into later dumps. Simulated duration about 6 ms.
  static task loop_commit_words(lmk_env env, string name);
    lmk_loop_bench bench = new(env, name);
    lmk_model_rec observed[$];
    longint start;
    bit [63:0] last_b = 0;
    int unsigned compared = 0;
    void'(bench.add_gps(20, 512.0, 2200.0));
    void'(bench.add_glo(-5, 300.0, 1400.0));
    env.max_cycles = 800_000;
    bench.setup();
    bench.standard_profiles();
    start = bench.block_ahead(BAND_GPS, 8);
    bench.arm_owned(3, bench.offset_truth(0, 0, start, 1, 100.0, 0.25), 1'b1, 1'b0);
    bench.arm_owned(40, bench.offset_truth(1, 3, bench.block_ahead(BAND_GLO, 16), 1, 100.0, 0.25), 1'b1, 1'b0);
    while (env.fe.strobes < start * 256 + 6 * 40_000) begin
      lmk_ctx_pkg::ctx_rate_a_t a;
      lmk_ctx_pkg::ctx_rate_b_t b;
      lmk_ctx_pkg::ctx_rate_b_t b_again;
      env.wait_cycles(500);

      // A commit between the two reads would pair new RATE_B with old RATE_A
      env.host.read_word(3, 6, b);
      do begin
        b_again = b;
        env.host.read_word(3, 5, a);
        env.host.read_word(3, 6, b);
      end while (b != b_again);
      if (b != last_b) begin
        bit found = 0;
        foreach (bench.model.loop.trace[t]) begin
          lmk_loop_trace_t entry = bench.model.loop.trace[t];
          if (entry.slot != 3 || entry.target != b.target) continue;
          found = 1;
          compared++;
          if (!entry.committed) continue;
          for (int w = 2; w <= 4; w++) begin
            bit [31:0] value;
            bit [1:0] resp;
            longint expected = (w == 2) ? entry.eu : (w == 3) ? entry.df : entry.dd;
            env.host.read_loop_word(3, w, value, resp);
            if (value != 32'(expected))
              bench.fail($sformatf("loop word %0d after the dump of epoch %0d reads %0d, model %0d", w, entry.epoch,
                                   $signed(value), expected));
          end
          if (entry.carr_rate != a.carr_rate || entry.code_rate != a.code_rate || 16'(entry.step) != b.carr_step ||
              16'(entry.code_step) != b.code_step)
            bench.fail($sformatf("commit for epoch %0d after the dump of epoch %0d: carrier %h code %h step %0d code step %0d, model %h %h %0d %0d",
                                 b.target, entry.epoch, a.carr_rate, a.code_rate, $signed(b.carr_step),
                                 $signed(b.code_step), entry.carr_rate, entry.code_rate, entry.step,
                                 entry.code_step));
        end
        if (!found) bench.fail($sformatf("shadow holds a commit for epoch %0d that the model does not make", b.target));
      end
      last_b = b;
    end
    if (compared < 3) bench.fail($sformatf("%0d commits compared", compared));
    bench.finish(observed);
  endtask

  // LOOPS CLOSED BY THE HOST
  // Two slots with rate_hw clear start 4 Hz and a twentieth of a chip off the truth. The software
  // loop reads every dump from the ring and commits new rates, one integration ahead, and the model
  // applies the same commits, so every dump and latch stays bit-exact. After 10 ms of pull-in the
  // slots must hold phase lock, with no cycle slip against the truth between TICs 5 ms apart, and
  // from 25 ms on the transmission time rebuilt at each TIC must stay within 100 ns of the truth.
  // Simulated duration is the given length plus about 1 ms.
  static task loop_host_closed(lmk_env env, string name, int unsigned length_ms);
    lmk_track_bench bench = new(env, name);
    lmk_soft_loop software = new(env.host);
    lmk_loop_commit_hook hook = new(bench);
    lmk_model_rec observed[$];
    int slots[2] = '{5, 30};
    int sats[2] = '{0, 1};
    int unsigned antennas[2] = '{1, 2};
    lmk_track_arm_t arms[2];
    longint glo_start;
    longint gps_start;
    longint unsigned first_sample;
    longint unsigned tic_first;
    int unsigned tic_count;
    real worst_time[2] = '{0.0, 0.0};

    void'(bench.add_gps(14, 333.3, 1800.0));
    void'(bench.add_glo(2, 91.0, -2300.0));
    env.max_cycles = 64'(length_ms + 4) * 80_000;
    bench.setup();
    software.listener = hook;
    software.pll_bandwidth = 15.0;
    software.fll_bandwidth = 10.0;
    software.dll_bandwidth = 10.0;
    glo_start = bench.block_ahead(BAND_GLO, 16);
    gps_start = bench.block_ahead(BAND_GPS, 8);
    foreach (slots[k]) begin
      bit glonass = env.gen.sats[sats[k]].glonass;
      int unsigned d = glonass ? 2 : 4;
      int unsigned length = glonass ? GLO_CODE_LEN : GPS_CODE_LEN;
      real mixer = glonass ? 12.0e6 : -14.58e6;
      arms[k] = bench.from_truth(sats[k], antennas[k], glonass ? glo_start : gps_start, 1);
      arms[k].carr_rate += 32'(longint'($floor(4.0 * d / 40.0e6 * 4294967296.0)));
      lmk_track_bench::set_position(arms[k], lmk_track_bench::position(length, arms[k].epoch,
                                    arms[k].chip, arms[k].frac) + (longint'(1) <<< 32) / 20);
      bench.arm_slot(slots[k], arms[k]);
      software.own(slots[k], glonass, env.gen.sats[sats[k]].channel, 1, arms[k].spacing, arms[k].carr_rate,
               arms[k].code_rate, arms[k].epoch, mixer);
    end
    first_sample = glo_start * 128;

    // TICs every 5 ms from 10 ms on, the last one at least 0.1 ms before the end
    tic_first = 4 * ((first_sample + 10 * 40_000) / 4);
    tic_count = 0;
    while (tic_first + 64'(tic_count) * 200_000 + 4_000 < first_sample + 64'(length_ms) * 40_000)
      tic_count++;
    bench.periodic_tic(tic_first, 5 * 40_000, tic_count);

    fork
      software.run();
    join_none
    while (env.fe.strobes < tic_first + 64'(tic_count - 1) * 200_000 + 1_000) env.wait_cycles(1000);
    env.host.write(R_TIC_CTRL, 32'h0);
    while (env.fe.strobes < first_sample + 64'(length_ms) * 40_000) env.wait_cycles(2000);
    software.stop = 1'b1;
    while (software.running) env.wait_cycles(100);
    foreach (software.records[r]) bench.drained.push_back(software.records[r]);
    bench.finish(observed);

    if ($test$plusargs("DEBUG_COMMITS")) begin
      foreach (bench.model.outcomes[u])
        $display("outcome slot %0d rate %0d commit %0d target %0d late %0d epoch %0d round %0d",
                 bench.model.outcomes[u].slot, bench.model.outcomes[u].rate,
                 bench.model.outcomes[u].commit_cycle, bench.model.outcomes[u].target,
                 bench.model.outcomes[u].late, bench.model.outcomes[u].epoch,
                 bench.model.outcomes[u].round_start);
      foreach (observed[o]) if (observed[o].slot == 5) $display("dut %s", observed[o].describe());
      for (int o = 0; o < bench.model.expect_slot[5].size(); o++)
        $display("model %s", bench.model.expect_slot[5][o].describe());
    end
    // COMMITS AND LOCK
    foreach (slots[k]) begin
      lmk_soft_slot_t state = software.slots[slots[k]];
      real t_end = real'(env.fe.strobes) / 40.0e6;
      lmk_sat sat = env.gen.sats[sats[k]];
      real truth_hz = state.if_hz + sat.doppler_at(t_end);
      real quality = 0.0;
      if (state.commits < length_ms / 2 || state.refused > 0)
        bench.fail($sformatf("slot %0d: %0d commits accepted and %0d refused over %0d dumps", slots[k],
                             state.commits, state.refused, state.dumps));
      for (int i = 10; i < state.lock_sum.size(); i++) quality += state.lock_sum[i];
      if (state.lock_sum.size() > 10) quality /= state.lock_sum.size() - 10;
      // The mean over the last ten commits, because each one carries the PLL's proportional term
      if (state.freq_log.size() >= 10) begin
        real mean = 0.0;
        for (int i = state.freq_log.size() - 10; i < state.freq_log.size(); i++) mean += state.freq_log[i];
        mean /= 10.0;
        if (mean - truth_hz > 5.0 || truth_hz - mean > 5.0)
          bench.fail($sformatf("slot %0d: loop at %0.2f Hz over its last ten commits, truth %0.2f Hz", slots[k],
                               mean, truth_hz));
      end else bench.fail($sformatf("slot %0d: %0d commits", slots[k], state.freq_log.size()));
      $display("%s: slot %0d %0d dumps, %0d commits, mean cos 2 phi %0.2f after 10 ms, frequency error %0.2f Hz",
               name, slots[k], state.dumps, state.commits, quality, state.freq - truth_hz);
    end

    // Phase lock: the latched carrier phase keeps its offset from the truth, within a fraction of
    // a cycle, from one TIC to the next, so no cycle slips between them
    foreach (slots[k]) begin
      real previous = 0.0;
      bit have = 0;
      int unsigned d = env.gen.sats[sats[k]].glonass ? 2 : 4;
      real fcw = env.gen.sats[sats[k]].glonass ? real'(bench.glo_fcw) : real'($signed(bench.gps_fcw));
      foreach (observed[o]) begin
        real latched;
        real truth;
        real offset;
        if (observed[o].kind != REC_MEAS || observed[o].slot != 8'(slots[k])) continue;
        latched = real'($signed(observed[o].word[3])) + real'(observed[o].word[4]) / 4294967296.0;
        truth = env.gen.carrier_cycles(sats[k], antennas[k], observed[o].sample_time) -
                real'(observed[o].sample_time) * fcw / 4294967296.0;
        offset = latched - truth;
        if (have) begin
          real step = offset - previous;
          if (step > 0.2 || step < -0.2)
            bench.fail($sformatf("slot %0d TIC %0d: carrier phase moved %0.3f cycle against the truth since the last TIC",
                                 slots[k], observed[o].aux, step));
        end
        previous = offset;
        have = 1;
      end
    end

    // TRANSMISSION TIME AT EACH TIC
    foreach (observed[o]) begin
      if (observed[o].kind == REC_MEAS) begin
        int k = (observed[o].slot == 8'(slots[0])) ? 0 : 1;
        bit glonass = env.gen.sats[sats[k]].glonass;
        real rebuilt = lmk_meas::transmit_time(glonass, observed[o].word);
        real truth = lmk_meas::truth(env.gen, sats[k], antennas[k], observed[o].sample_time);
        real error = rebuilt - truth;
        if (error < 0.0) error = -error;
        if (error > worst_time[k]) worst_time[k] = error;
        $display("%s: slot %0d TIC %0d transmission time %0.9f s, off the truth by %0.1f ns", name,
                 slots[k], observed[o].aux, rebuilt, (rebuilt - truth) * 1.0e9);
        if (observed[o].sample_time >= first_sample + 25 * 40_000 && error > 100.0e-9)
          bench.fail($sformatf("slot %0d TIC %0d: transmission time off the truth by %0.1f ns", slots[k],
                               observed[o].aux, (rebuilt - truth) * 1.0e9));
      end
    end
    $display("%s: largest transmission time error %0.1f ns (GPS) and %0.1f ns (GLONASS) over %0d TICs",
             name, worst_time[0] * 1.0e9, worst_time[1] * 1.0e9, tic_count);
  endtask

endclass
