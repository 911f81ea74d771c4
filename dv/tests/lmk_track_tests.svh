class lmk_track_listener extends lmk_fe_listener;

  lmk_model_track model;

  function new(lmk_model_track model);
    this.model = model;
  endfunction

  virtual function void on_strobe(longint unsigned cycle, longint unsigned index, bit [3:0] valid,
                                  bit [3:0] i[4], bit [3:0] q[4]);
    model.on_strobe(cycle, index, i, q);
  endfunction

endclass

// Slot set-up in the terms of the context words
typedef struct {
  band_e       band;
  int unsigned prn;
  int          fdma;
  int unsigned antenna;
  longint      start_block;
  bit [63:0]   carr;
  bit [31:0]   carr_rate;
  bit [31:0]   code_rate;
  bit [31:0]   epoch;
  int unsigned chip;
  bit [31:0]   frac;
  int unsigned ms_in_bit;
  int unsigned int_len;
  int unsigned spacing;
  int unsigned partial;
  bit          wipe;
  int unsigned profile;
} lmk_track_arm_t;

class lmk_track_bench;

  lmk_env              env;
  lmk_model_track      model;
  lmk_model_scoreboard sb;
  lmk_track_listener   listener;
  string               name;

  bit [31:0]           gps_fcw;
  bit [31:0]           glo_fcw;
  int unsigned         gps_shift = 11;
  int unsigned         glo_shift = 11;
  bit [31:0]           ring_base = 32'h0010_0000;
  int unsigned         ring_size = 8192;
  lmk_record           drained[$];
  longint unsigned     begin_cycle;
  int unsigned         failures;

  function new(lmk_env env, string name);
    this.env = env;
    this.name = name;
    model = new();
    sb = new(name);
    listener = new(model);
    gps_fcw = 32'(longint'($floor(-14.58e6 / 40.0e6 * 4294967296.0 + 0.5)));
    glo_fcw = 32'(longint'($floor(12.0e6 / 40.0e6 * 4294967296.0 + 0.5)));
  endfunction

  function void fail(string text);
    failures++;
    lmk_fail($sformatf("%s: %s", name, text));
  endfunction

  // RESET AND CONFIGURATION
  // Strobes are held off until the front ends are configured, so every mixer phase is the plain
  // sum of its frequency word from input sample 0.
  task setup(bit with_noise = 1'b1);
    bit [15:0] base;
    env.fe.period = 32'hFFFF_FFFF;
    env.gen.noise_on = with_noise;
    env.fe.add_listener(listener);
    env.reset(10);
    env.wait_init();
    for (int a = 0; a < NUM_ANT; a++) begin
      base = R_DFE_BASE + 16'(a) * R_DFE_STRIDE;
      env.host.write(base + lmk_reg_pkg::ADDR_DFE_DC_CTRL, 32'h0);
      env.host.write(base + lmk_reg_pkg::ADDR_DFE_GPS_FCW, gps_fcw);
      env.host.write(base + lmk_reg_pkg::ADDR_DFE_GLO_FCW, glo_fcw);
      env.host.write(base + lmk_reg_pkg::ADDR_DFE_REQ_SHIFT, {24'h0, 4'(glo_shift), 4'(gps_shift)});
      model.dfe[a].dc_shift = 0;
      model.dfe[a].gps_fcw = gps_fcw;
      model.dfe[a].glo_fcw = glo_fcw;
      model.dfe[a].gps_shift = gps_shift;
      model.dfe[a].glo_shift = glo_shift;
    end
    env.host.setup_ring(ring_base, ring_size);

    env.host.write(R_FE_CTRL, 32'h0000_000F);
    env.wait_cycles(4);
    env.fe.period = 2;
    begin_cycle = env.cycle();
    env.wait_cycles(400);
  endtask

  // SATELLITES
  function lmk_sat add_gps(int unsigned prn, real code_chips, real doppler);
    lmk_sat sat = new();
    sat.glonass = 0;
    sat.prn = prn;
    sat.code_chips = code_chips;
    sat.doppler = doppler;
    sat.carr_cycles = 0.25 * prn;
    sat.cn0 = 48.0;
    sat.azimuth = 0.7 * prn;
    sat.data_seed = prn;
    env.gen.add(sat);
    return sat;
  endfunction

  function lmk_sat add_glo(int channel, real code_chips, real doppler);
    lmk_sat sat = new();
    sat.glonass = 1;
    sat.channel = channel;
    sat.code_chips = code_chips;
    sat.doppler = doppler;
    sat.carr_cycles = 0.1 * (channel + 8);
    sat.cn0 = 48.0;
    sat.azimuth = 0.9 * (channel + 8);
    sat.data_seed = 100 + channel;
    env.gen.add(sat);
    return sat;
  endfunction

  // Slot state at the first sample of its start block, from the generator's truth
  function lmk_track_arm_t from_truth(int s, int unsigned antenna, longint start_block,
                                      int unsigned int_len, int unsigned partial = 0);
    lmk_track_arm_t arm;
    lmk_sat sat = env.gen.sats[s];
    int unsigned d = sat.glonass ? 2 : 4;
    longint unsigned n0 = start_block * BLOCK_LEN;
    longint unsigned m0 = n0 * d;
    real chips = env.gen.code_chips(s, antenna, m0);
    real cycles = env.gen.carrier_cycles(s, antenna, m0);
    real fcw = sat.glonass ? real'(glo_fcw) : real'($signed(gps_fcw));
    real mixed = cycles - (real'(m0) * fcw) / 4294967296.0;
    real hz = (sat.carrier_hz() - 1590.0e6) + sat.doppler - fcw / 4294967296.0 * 40.0e6;
    real chip_rate = sat.chip_rate() * (1.0 + sat.doppler / sat.carrier_hz());
    real epochs = $floor(chips / sat.code_len());
    real in_code = chips - epochs * sat.code_len();

    arm.band = sat.glonass ? BAND_GLO : BAND_GPS;
    arm.prn = sat.glonass ? 0 : sat.prn;
    arm.fdma = sat.channel;
    arm.antenna = antenna;
    arm.start_block = start_block;
    arm.carr[63:32] = 32'(longint'($floor(mixed - $floor(mixed / 4294967296.0) * 4294967296.0)));
    arm.carr[31:0] = 32'(longint'($floor((mixed - $floor(mixed)) * 4294967296.0)));
    arm.carr_rate = 32'(longint'($floor(hz * d / 40.0e6 * 4294967296.0 + 0.5)));
    arm.code_rate = 32'(longint'($floor(chip_rate * d / 40.0e6 * 4294967296.0 + 0.5)));
    arm.epoch = 32'(longint'(epochs));
    arm.chip = int'($floor(in_code));
    arm.frac = 32'(longint'($floor((in_code - $floor(in_code)) * 4294967296.0)));
    arm.ms_in_bit = int'(longint'(epochs) % 20);
    arm.int_len = int_len;
    arm.partial = partial;
    arm.spacing = 4;
    arm.wipe = 0;
    arm.profile = 0;
    return arm;
  endfunction

  // Code phase as one number of 2^-32 chips
  static function longint position(int unsigned length, bit [31:0] epoch, int unsigned chip,
                                   bit [31:0] frac);
    return ((longint'(epoch) * length + chip) <<< 32) + longint'(frac);
  endfunction

  static function void set_position(ref lmk_track_arm_t arm, input longint value);
    int unsigned length = (arm.band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
    longint chips = value >>> 32;
    arm.frac = value[31:0];
    arm.epoch = 32'(chips / length);
    arm.chip = int'(chips % length);
    arm.ms_in_bit = int'(arm.epoch % 20);
  endfunction

  // First epoch of the run on the given sample after the start block's first one, half a code
  // step past the boundary so that later epochs keep their spacing for many milliseconds
  static function void place_epoch(ref lmk_track_arm_t arm, input longint samples);
    int unsigned length = (arm.band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
    longint boundary = (longint'(arm.epoch + 1) * length) <<< 32;
    set_position(arm, boundary - longint'(arm.code_rate) * samples + longint'(arm.code_rate / 2));
  endfunction

  // ARM
  task arm_slot(int unsigned slot, lmk_track_arm_t arm, bit expect_accept = 1'b1, bit retry = 1'b1);
    lmk_ctx_pkg::ctx_param_t param;
    lmk_ctx_pkg::ctx_ctrl_t  ctrl;
    lmk_ctx_pkg::ctx_rates_t rates;
    lmk_ctx_pkg::ctx_code_t  code;
    bit [63:0] words[5];
    int unsigned index[5] = '{0, 1, 2, 3, 4};
    bit [1:0] resp;
    bit predicted;

    param = '0;
    param.start_block = 16'(arm.start_block);
    param.profile = 3'(arm.profile);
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
      bit [63:0] readback;
      env.host.write_word(slot, index[w], words[w]);
      if (env.host.last_resp != RESP_OKAY)
        fail($sformatf("slot %0d word %0d write answered %0d", slot, index[w], env.host.last_resp));
      env.host.read_word(slot, index[w], readback);
      if (readback != words[w])
        fail($sformatf("slot %0d word %0d reads %h after a write of %h (idle slot)", slot, index[w],
                       readback, words[w]));
      model.write_word(slot, index[w], words[w]);
    end
    env.host.arm(slot, resp);
    predicted = model.arm(slot, env.axil.last_b_cycle);
    if (predicted != expect_accept)
      fail($sformatf("slot %0d: the model answers %0d to an arm the test expects %0d", slot,
                     predicted, expect_accept));
    if ((resp == RESP_OKAY) != predicted) begin
      bit [31:0] flags;
      bit [31:0] status;
      bit [31:0] newest;
      bit [63:0] readback[5];
      env.host.read(env.host.slot_addr(slot, 32'(R_SLOT_FLAGS)), flags);
      env.host.read(env.host.slot_addr(slot, 32'(R_SLOT_STATUS)), status);
      env.host.read((arm.band == BAND_GLO) ? R_GLO_BLOCK : R_GPS_BLOCK, newest);
      foreach (readback[w]) env.host.read_word(slot, w, readback[w]);
      $display("%s: slot %0d status %h flags %h newest register %0d words %p written %p", name, slot,
               status, flags, newest, readback, words);
    end
    if ((resp == RESP_OKAY) != predicted)
      fail($sformatf("slot %0d arm for block %0d (newest %0d) answered %0d at cycle %0d, expected %s",
                     slot, arm.start_block, model.newest(arm.band, env.axil.last_b_cycle), resp,
                     env.axil.last_b_cycle, predicted ? "OKAY" : "SLVERR"));

    // After a wrong refusal the arm is tried once more, so the rest of the run still checks
    // the slot. The failure above stands.
    if (predicted && resp != RESP_OKAY && retry) begin
      model.cancel_arm(slot);
      arm_slot(slot, arm, expect_accept, 1'b0);
    end
  endtask

  // Blocks ahead of the newest for the given band
  function longint block_ahead(band_e band, int unsigned ahead);
    return model.newest(band, env.cycle()) + ahead;
  endfunction

  // SHADOW COMMITS
  task commit_rate(int unsigned slot, bit [31:0] carr_rate, bit [31:0] code_rate,
                   bit signed [15:0] carr_step, bit signed [15:0] code_step, bit [31:0] target,
                   output bit accepted);
    bit [1:0] resp;
    longint unsigned b_cycle;
    int answer;
    lmk_ctx_pkg::ctx_rate_a_t rate_a;
    lmk_ctx_pkg::ctx_rate_b_t rate_b;
    env.host.commit_rate(slot, carr_rate, code_rate, carr_step, code_step, target, resp, b_cycle);
    rate_a.carr_rate = carr_rate;
    rate_a.code_rate = code_rate;
    rate_b.target = target;
    rate_b.carr_step = carr_step;
    rate_b.code_step = code_step;
    accepted = record_commit(slot, 1, resp, b_cycle, rate_a, rate_b, '0);
  endtask

  task commit_mode(int unsigned slot, lmk_ctx_pkg::ctx_mode_t mode, output bit accepted);
    bit [1:0] resp;
    longint unsigned b_cycle;
    env.host.commit_mode(slot, mode.int_len, mode.spacing, mode.partial, mode.wipe, mode.profile,
                         mode.align, mode.ms_in_bit, mode.target, resp, b_cycle);
    accepted = record_commit(slot, 0, resp, b_cycle, '0, '0, mode);
  endtask

  // Compares the answer with the model, and hands an accepted commit to the model
  function bit record_commit(int unsigned slot, bit rate, bit [1:0] resp, longint unsigned b_cycle,
                             lmk_ctx_pkg::ctx_rate_a_t rate_a, lmk_ctx_pkg::ctx_rate_b_t rate_b,
                             lmk_ctx_pkg::ctx_mode_t mode);
    int answer = model.commit_answer(slot, rate, b_cycle);
    bit accepted = resp == RESP_OKAY;
    if (answer != 2 && accepted != answer[0])
      fail($sformatf("slot %0d %s commit at cycle %0d answered %0d, model expects %s", slot,
                     rate ? "rate" : "mode", b_cycle, resp, answer ? "OKAY" : "SLVERR"));
    if (answer == 2)
      $display("%s: slot %0d %s commit at cycle %0d falls in the store window, answered %0d", name,
               slot, rate ? "rate" : "mode", b_cycle, resp);
    if (accepted) begin
      if (rate) model.commit_rate(slot, rate_a, rate_b, b_cycle);
      else model.commit_mode(slot, mode, b_cycle);
    end
    return accepted;
  endfunction

  // TIC
  task periodic_tic(longint unsigned first, int unsigned period, int unsigned count);
    env.host.write(R_TIC_PERIOD, period);
    env.host.write(R_TIC_FIRST_LO, first[31:0]);
    env.host.write(R_TIC_FIRST_HI, first[63:32]);
    env.host.write(R_TIC_CTRL, 32'h1);
    for (int k = 0; k < count; k++) model.add_tic(first + longint'(k) * period, 16'(k + 1), 2'b01);
  endtask

  // CHECKING
  static function lmk_model_rec convert(lmk_record r);
    lmk_model_rec rec = new(rec_type_e'(r.type_), r.slot);
    rec.flags = r.flags;
    rec.seq = r.seq;
    rec.sample_time = r.time_;
    rec.aux = r.aux;
    foreach (rec.word[w]) rec.word[w] = r.word[w];
    return rec;
  endfunction

  task drain();
    env.host.drain(drained);
  endtask

  // Lets the pipeline settle, reads the ring and compares every record with the model
  task finish(output lmk_model_rec observed[$]);
    longint unsigned settle;
    env.wait_cycles(3000);
    drain();
    settle = env.cycle() - 2000;
    model.advance(env.cycle());
    observed.delete();
    foreach (drained[r]) observed.push_back(convert(drained[r]));
    if (observed.size() > 0 && observed[0].seq != 0)
      fail($sformatf("first record has sequence %0d, expected 0", observed[0].seq));
    sb.allow_late_errors = model.late_total > 0;
    sb.check(model, observed, settle);
    foreach (sb.messages[m]) fail(sb.messages[m]);
    begin
      int unsigned late_pulses = 0;
      foreach (observed[o])
        if (observed[o].kind == REC_ERROR && observed[o].aux == ERR_LATE_UPDATE) late_pulses += observed[o].word[0];
      if (late_pulses != model.late_total)
        fail($sformatf("error records report %0d late updates, the model %0d", late_pulses,
                       model.late_total));
    end
    $display("%s: %0d records compared, %0d DUT records, %0d late updates in the model", name,
             sb.compared, observed.size(), model.late_total);

  endtask

  function int count_dumps(lmk_model_rec observed[$], int slot);
    int n = 0;
    foreach (observed[o]) if (observed[o].kind == REC_DUMP && observed[o].slot == slot) n++;
    return n;
  endfunction

  // Dump records of one slot from a list, in order
  static function void dumps_of(input lmk_model_rec list[$], input int slot, ref lmk_model_rec out[$]);
    out.delete();
    foreach (list[o]) if (list[o].kind == REC_DUMP && list[o].slot == slot) out.push_back(list[o]);
  endfunction

endclass

class lmk_track_tests;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "track_all48":        track_all48(env, name);
      "track_sample_once":  track_sample_once(env, name);
      "track_nco_sum":      track_nco_sum(env, name);
      "track_partial":      track_partial(env, name);
      "track_update_epoch": track_update_epoch(env, name);
      "track_epoch_edges":  track_epoch_edges(env, name);
      "track_tic_dump":     track_tic_dump(env, name);
      "track_glo_edge":     track_glo_edge(env, name);
      "track_lifecycle":    track_lifecycle(env, name);
      "track_code_steps":   track_code_steps(env, name);
      "track_words":        track_words(env, name);
      default: found = 1'b0;
    endcase
  endtask

  // 48 SLOTS
  // Twelve satellites, six of each system, each on all four antennas. Slot s takes satellite
  // s div 4 and antenna s mod 4, so every phase serves both bands.
  static task track_all48(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    int unsigned gps_prn[6] = '{1, 5, 9, 13, 17, 22};
    int glo_channel[6] = '{-7, -3, 0, 2, 4, 6};
    int unsigned lengths[4] = '{1, 2, 3, 1};
    longint glo_start;
    longint gps_start;
    longint unsigned tic_first;
    longint unsigned end_sample;

    for (int k = 0; k < 6; k++) begin
      void'(bench.add_gps(gps_prn[k], 100.0 + 137.3 * k, -3000.0 + 1100.0 * k));
      void'(bench.add_glo(glo_channel[k], 50.0 + 61.7 * k, 2500.0 - 900.0 * k));
    end
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 96);
    gps_start = bench.block_ahead(BAND_GPS, 48);
    for (int s = 0; s < NUM_SLOT; s++) begin
      int sat_index = s / 4;
      bit glonass = env.gen.sats[sat_index].glonass;
      int unsigned int_len = lengths[s % 4];
      lmk_track_arm_t arm = bench.from_truth(sat_index, s % 4, glonass ? glo_start : gps_start,
                                             int_len, int_len > 2 ? 2 : 0);
      arm.spacing = s % 8;
      bench.arm_slot(s, arm);
    end

    // Two TICs after every slot has started
    tic_first = 4 * ((glo_start * BLOCK_LEN * 2 + 50_000) / 4) + 4;
    bench.periodic_tic(tic_first, 40_000, 2);
    end_sample = tic_first + 2 * 40_000 + 30_000;
    while (env.fe.strobes < tic_first + 40_000 + 1_000) env.wait_cycles(1000);
    env.host.write(R_TIC_CTRL, 32'h0);
    while (env.fe.strobes < end_sample) env.wait_cycles(1000);
    bench.finish(observed);

    // Zero skew: every measurement record of a TIC carries its T
    for (int t = 0; t < 2; t++) begin
      int unsigned latched = 0;
      foreach (observed[o]) begin
        if (observed[o].kind == REC_MEAS && observed[o].aux == 16'(t + 1)) begin
          latched++;
          if (observed[o].sample_time != 48'(tic_first + t * 40_000))
            bench.fail($sformatf("TIC %0d: slot %0d latched at %0d", t + 1, observed[o].slot,
                                 observed[o].sample_time));
        end
      end
      if (latched != NUM_SLOT) bench.fail($sformatf("TIC %0d: %0d latches, expected 48", t + 1, latched));
    end
    for (int s = 0; s < NUM_SLOT; s++)
      if (bench.count_dumps(observed, s) == 0) bench.fail($sformatf("slot %0d wrote no dump", s));
  endtask

  // EVERY SAMPLE ONCE
  // Dumps of 1 ms must follow each other epoch by epoch, with the sample gap that the code rate
  // gives, computed here without the model.
  static task track_sample_once(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_rec dumps[$];
    longint glo_start;
    longint gps_start;
    lmk_track_arm_t arms[8];

    void'(bench.add_gps(3, 400.3, 1200.0));
    void'(bench.add_glo(1, 222.2, -800.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    gps_start = bench.block_ahead(BAND_GPS, 6);
    for (int k = 0; k < 8; k++) begin
      int slot = k * 6 + (k % 3);   // spread over engines and phases
      arms[k] = bench.from_truth(k % 2, k / 2, (k % 2) ? glo_start : gps_start, 1);
      bench.arm_slot(slot, arms[k]);
    end
    while (env.fe.strobes < (glo_start * 128) + 4 * 40_000) env.wait_cycles(1000);
    bench.finish(observed);

    for (int k = 0; k < 8; k++) begin
      int slot = k * 6 + (k % 3);
      int unsigned length = (arms[k].band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
      int unsigned d = (arms[k].band == BAND_GPS) ? 4 : 2;
      real per_epoch = real'(length) * 4294967296.0 / real'(arms[k].code_rate) * d;
      lmk_track_bench::dumps_of(observed, slot, dumps);
      if (dumps.size() < 3) bench.fail($sformatf("slot %0d: %0d dumps", slot, dumps.size()));
      for (int i = 1; i < dumps.size(); i++) begin
        real gap = real'(dumps[i].sample_time - dumps[i-1].sample_time);
        if (dumps[i].aux != dumps[i-1].aux + 1)
          bench.fail($sformatf("slot %0d dump %0d: epoch %0d after %0d", slot, i, dumps[i].aux,
                               dumps[i-1].aux));
        if (gap < per_epoch - d || gap > per_epoch + d)
          bench.fail($sformatf("slot %0d dump %0d: %0.0f input samples after the previous one, expected %0.1f",
                               slot, i, gap, per_epoch));
      end
    end
  endtask

  // NCO SUM
  // The latched phases must equal the armed phases plus the rate times the sample count.
  static task track_nco_sum(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_track_arm_t arms[NUM_SLOT];
    int slots[6] = '{0, 13, 26, 39, 7, 44};
    longint glo_start;
    longint gps_start;
    longint unsigned tic_first;
    int unsigned checked = 0;

    void'(bench.add_gps(7, 800.9, -2100.0));
    void'(bench.add_glo(-2, 17.5, 3300.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    gps_start = bench.block_ahead(BAND_GPS, 6);
    foreach (slots[k]) begin
      arms[slots[k]] = bench.from_truth(k % 2, k % 4, (k % 2) ? glo_start : gps_start, 2);
      bench.arm_slot(slots[k], arms[slots[k]]);
    end
    tic_first = 4 * ((glo_start * 128 + 30_000) / 4);
    bench.periodic_tic(tic_first, 40_000, 3);
    while (env.fe.strobes < tic_first + 2 * 40_000 + 1_000) env.wait_cycles(1000);
    env.host.write(R_TIC_CTRL, 32'h0);
    env.wait_cycles(8_000);
    bench.finish(observed);

    foreach (observed[o]) begin
      if (observed[o].kind == REC_MEAS) begin
        lmk_track_arm_t arm = arms[observed[o].slot];
        int unsigned d = (arm.band == BAND_GPS) ? 4 : 2;
        int unsigned length = (arm.band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
        longint count = longint'(observed[o].sample_time / d) - arm.start_block * BLOCK_LEN;
        bit [63:0] carr = arm.carr + {{32{arm.carr_rate[31]}}, arm.carr_rate} * count;
        longint code = lmk_track_bench::position(length, arm.epoch, arm.chip, arm.frac)
                       + longint'(arm.code_rate) * count;
        longint latched = lmk_track_bench::position(length, observed[o].word[0],
                                                    observed[o].word[1][9:0], observed[o].word[2]);
        checked++;
        if ({observed[o].word[3], observed[o].word[4]} != carr)
          bench.fail($sformatf("slot %0d TIC %0d: carrier %h, sum of increments %h",
                               observed[o].slot, observed[o].aux,
                               {observed[o].word[3], observed[o].word[4]}, carr));
        if (latched != code)
          bench.fail($sformatf("slot %0d TIC %0d: code %0d, sum of increments %0d (2^-32 chip)",
                               observed[o].slot, observed[o].aux, latched, code));
        if (observed[o].word[1][20:16] != 5'(observed[o].word[0] % 20))
          bench.fail($sformatf("slot %0d TIC %0d: ms-in-bit %0d", observed[o].slot,
                               observed[o].aux, observed[o].word[1][20:16]));
      end
    end
    if (checked != 3 * 6) bench.fail($sformatf("%0d latches checked, expected 18", checked));
  endtask

  // PARTIAL PLUS REMAINDER
  // A slot with partials and a 1 ms twin on the same signal and state: the partial must be the
  // sum of the twin's first dumps, and the total the sum of all of them.
  static task track_partial(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_rec long_dumps[$];
    lmk_model_rec short_dumps[$];
    int unsigned lengths[4] = '{6, 5, 4, 3};
    int unsigned partials[4] = '{2, 1, 3, 2};
    longint glo_start;
    longint gps_start;
    int unsigned checked = 0;
    int unsigned checked_pair[4] = '{0, 0, 0, 0};

    void'(bench.add_gps(11, 300.0, 700.0));
    void'(bench.add_glo(3, 100.0, -1500.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    gps_start = bench.block_ahead(BAND_GPS, 6);
    for (int k = 0; k < 4; k++) begin
      bit glonass = k % 2;
      longint start = glonass ? glo_start : gps_start;
      lmk_track_arm_t arm = bench.from_truth(k % 2, k, start, lengths[k], partials[k]);
      lmk_track_arm_t twin = bench.from_truth(k % 2, k, start, 1, 0);
      twin.spacing = arm.spacing;
      bench.arm_slot(k * 12 + 1, arm);
      bench.arm_slot(k * 12 + 5, twin);
    end
    while (env.fe.strobes < glo_start * 128 + 14 * 40_000) env.wait_cycles(2000);
    bench.finish(observed);

    for (int k = 0; k < 4; k++) begin
      int unsigned first_twin = 0;
      lmk_track_bench::dumps_of(observed, k * 12 + 1, long_dumps);
      lmk_track_bench::dumps_of(observed, k * 12 + 5, short_dumps);
      foreach (long_dumps[i]) begin
        int total[6];
        int part[6];
        int found = -1;
        longint epoch_end = long_dumps[i].aux;
        // Twin dumps of the epochs that this integration covers
        foreach (short_dumps[j]) if (short_dumps[j].aux == 16'(epoch_end)) found = j;
        if (found < int'(lengths[k])) continue;
        total = '{0, 0, 0, 0, 0, 0};
        part = '{0, 0, 0, 0, 0, 0};
        for (int e = 0; e < lengths[k]; e++) begin
          lmk_model_rec twin = short_dumps[found - lengths[k] + 1 + e];
          for (int w = 0; w < 6; w++) begin
            total[w] += $signed(twin.word[w]);
            if (e < partials[k]) part[w] += $signed(twin.word[w]);
          end
        end
        checked++;
        checked_pair[k]++;
        if (!long_dumps[i].flags[DUMP_F_PARTIAL])
          bench.fail($sformatf("slot %0d dump %0d: partial_valid clear", k * 12 + 1, i));
        for (int w = 0; w < 6; w++) begin
          if ($signed(long_dumps[i].word[w]) != total[w])
            bench.fail($sformatf("slot %0d dump %0d word %0d: total %0d, twin sum %0d", k * 12 + 1,
                                 i, w, $signed(long_dumps[i].word[w]), total[w]));
          if ($signed(long_dumps[i].word[6 + w]) != part[w])
            bench.fail($sformatf("slot %0d dump %0d word %0d: partial %0d, twin sum %0d",
                                 k * 12 + 1, i, 6 + w, $signed(long_dumps[i].word[6 + w]), part[w]));
        end
      end
    end
    foreach (checked_pair[k])
      if (checked_pair[k] == 0) bench.fail($sformatf("slot %0d: no integration checked against its twin", k * 12 + 1));
    $display("%s: %0d integrations checked against their twins", name, checked);
  endtask

  // UPDATE EPOCHS
  // Each slot gets a rate update and then a mode update whose target epoch lies in a known block.
  // The commit's response is placed on cycle 190 or 191 of the round before the one that
  // processes that block. The write latency is measured first with a commit into an idle slot of
  // the same engine, which is refused, issued at the same round offset one round earlier.
  static task track_update_epoch(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    int slots[8] = '{0, 1, 14, 15, 28, 29, 42, 43};   // phases 0 to 3, GPS and GLONASS
    lmk_track_arm_t arms[8];
    longint glo_start;
    longint gps_start;
    int unsigned hits[int];
    int unsigned skipped = 0;
    longint correction[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    bit [1:0] covered[8];             // by phase and band, bit 0 for cycle 190 and bit 1 for 191

    // The GLONASS epochs fall half a millisecond after the GPS ones, so the two slots of a phase
    // need their commits at different times.
    void'(bench.add_gps(19, 10.0, 500.0));
    void'(bench.add_glo(5, 275.0, -500.0));
    env.max_cycles = 3_000_000;
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    gps_start = bench.block_ahead(BAND_GPS, 6);
    foreach (slots[k]) begin
      arms[k] = bench.from_truth(k % 2, k % 4, (k % 2) ? glo_start : gps_start, 1);
      bench.arm_slot(slots[k], arms[k]);
    end
    env.wait_cycles(12_000);

    // Trip 0 learns how much later a real commit answers than the refused probe. Trips 1 and 2
    // then aim at cycles 190 and 191 with that correction, mode updates first and rates second.
    for (int trip = 0; trip < 3; trip++) begin
      longint unsigned want[8];
      bit [31:0] targets[8];
      int unsigned aim[8];
      int order[$];

      // Target epochs two ahead, and the cycle each commit must answer on
      foreach (slots[k]) begin
        lmk_model_slot slot = bench.model.slots[slots[k]];
        int unsigned length = slot.code_length();
        longint start_n = arms[k].start_block * BLOCK_LEN;
        longint pos0 = lmk_track_bench::position(length, arms[k].epoch, arms[k].chip, arms[k].frac);
        longint goal;
        longint n_target;
        longint block;
        longint glo_block;
        targets[k] = slot.last_raised + 3 + k / 2;
        goal = (longint'(targets[k]) * length) <<< 32;
        n_target = start_n + (goal - pos0 + longint'(arms[k].code_rate) - 1) / longint'(arms[k].code_rate);
        block = n_target / BLOCK_LEN;
        glo_block = (slot.band == BAND_GLO) ? block : 2 * block + 1;
        want[k] = bench.model.predict_round(glo_block) - ROUND_CYCLES + COPY_CYCLE + ((k + trip) % 2);
        aim[k] = COPY_CYCLE + ((k + trip) % 2);
        order.push_back(k);
      end
      order.sort() with (want[item]);

      foreach (order[i]) begin
        int k = order[i];
        lmk_model_slot slot = bench.model.slots[slots[k]];
        int probe_slot = (slots[k] + 24) % NUM_SLOT;
        longint unsigned issue;
        longint unsigned latency;
        bit [1:0] resp;
        lmk_ctx_pkg::ctx_rate_a_t rate_a;
        lmk_ctx_pkg::ctx_rate_b_t rate_b;
        lmk_ctx_pkg::ctx_mode_t mode = '0;

        rate_a.carr_rate = slot.carr_rate + 32'd1000;
        rate_a.code_rate = slot.code_rate;
        rate_b.target = targets[k];
        rate_b.carr_step = 16'h0100;
        rate_b.code_step = 16'h0;
        mode.target = targets[k];
        mode.int_len = 1;
        mode.spacing = 3'(k + 1);
        mode.profile = 3'(k);

        if (env.cycle() + 340 > want[k]) begin
          skipped++;
          $display("%s: slot %0d commit for epoch %0d left out, its copy cycle is too close", name,
                   slots[k], targets[k]);
          continue;
        end

        // Latency probe
        issue = want[k] - ROUND_CYCLES - 6;
        env.wait_cycles(int'(issue - env.cycle()));
        issue = env.cycle();
        env.axil.write(env.host.slot_addr(probe_slot, 32'(R_SLOT_CTRL)), (trip != 1) ? 32'h4 : 32'h8, resp);
        latency = env.axil.last_b_cycle - issue;
        if (resp != RESP_SLVERR) bench.fail($sformatf("commit into idle slot %0d answered %0d", probe_slot, resp));

        // Staging, then the commit itself
        if (trip != 1) begin
          env.host.write(R_RATE_CARR, rate_a.carr_rate);
          env.host.write(R_RATE_CODE, rate_a.code_rate);
          env.host.write(R_RATE_STEPS, {rate_b.code_step, rate_b.carr_step});
          env.host.write(R_RATE_TARGET, rate_b.target);
        end else begin
          env.host.write(R_MODE_FIELDS, mode[31:0]);
          env.host.write(R_MODE_TARGET, mode.target);
        end
        issue = want[k] - latency - correction[k];
        if (env.cycle() >= issue) begin
          skipped++;
          continue;
        end
        env.wait_cycles(int'(issue - env.cycle()));
        env.axil.write(env.host.slot_addr(slots[k], 32'(R_SLOT_CTRL)), (trip != 1) ? 32'h4 : 32'h8, resp);
        void'(bench.record_commit(slots[k], trip != 1, resp, env.axil.last_b_cycle, rate_a, rate_b, mode));
        if (trip == 0) correction[k] = longint'(env.axil.last_b_cycle) - longint'(want[k]);
        begin
          int cycle_of_round = int'(longint'(env.axil.last_b_cycle) - longint'(want[k]) + aim[k]);
          hits[cycle_of_round]++;
          if (trip > 0 && (cycle_of_round == 190 || cycle_of_round == 191))
            covered[2 * (slots[k] / 12) + k % 2][cycle_of_round - 190] = 1'b1;
        end
      end
      env.wait_cycles(4 * 4 * ROUND_CYCLES * 4);
    end
    bench.finish(observed);

    foreach (hits[c]) $display("%s: %0d commits answered on cycle %0d of the round", name, hits[c], c);
    foreach (covered[c])
      if (covered[c] != 2'b11)
        bench.fail($sformatf("phase %0d %s: commits on round cycles 190 and 191 covered %b", c / 2,
                             c % 2 ? "GLONASS" : "GPS", covered[c]));
    if (!hits.exists(190) || !hits.exists(191))
      bench.fail("commits did not reach both round cycles 190 and 191, so the corner is not covered");
    if (skipped > 0) bench.fail($sformatf("%0d commits could not be placed", skipped));
    if (bench.model.late_total == 0) bench.fail("no update was late, so the cycle 191 case is not exercised");
    $display("%s: %0d late updates in the model", name, bench.model.late_total);
  endtask

  // EPOCH EDGES
  // Initial code phases put the first epoch on samples 0, 1, 62 and 63 of a block.
  static task track_epoch_edges(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    int unsigned positions[4] = '{0, 1, 62, 63};
    bit [3:0] seen[2];
    longint glo_start;
    longint gps_start;

    void'(bench.add_gps(2, 0.0, 0.0));
    void'(bench.add_glo(-1, 0.0, 0.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    gps_start = bench.block_ahead(BAND_GPS, 6);
    for (int k = 0; k < 8; k++) begin
      lmk_track_arm_t arm = bench.from_truth(k % 2, k / 2, (k % 2) ? glo_start : gps_start, 1);
      lmk_track_bench::place_epoch(arm, 3 * BLOCK_LEN + positions[k / 2]);
      bench.arm_slot(k * 6 + 3, arm);
    end
    while (env.fe.strobes < glo_start * 128 + 5 * 40_000) env.wait_cycles(2000);
    bench.finish(observed);

    seen = '{4'h0, 4'h0};
    foreach (observed[o]) begin
      if (observed[o].kind == REC_DUMP) begin
        int unsigned d = observed[o].flags[DUMP_F_BAND] ? 2 : 4;
        int unsigned n = int'((observed[o].sample_time / d) % BLOCK_LEN);
        foreach (positions[p]) if (n == positions[p]) seen[observed[o].flags[DUMP_F_BAND]][p] = 1;
      end
    end
    if (seen[0] != 4'hF || seen[1] != 4'hF)
      bench.fail($sformatf("dumps on block samples 0, 1, 62, 63: GPS %b GLONASS %b", seen[0], seen[1]));
  endtask

  // TIC ON A DUMP SAMPLE
  static task track_tic_dump(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    longint glo_start;
    longint unsigned tic;
    bit coincide = 0;
    lmk_track_arm_t arm;
    lmk_track_arm_t gps_arm;

    void'(bench.add_gps(4, 0.0, 0.0));
    void'(bench.add_glo(0, 0.0, 0.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 16);

    // The third epoch of each slot, and so its second dump, falls on input sample T
    tic = 2 * (glo_start * BLOCK_LEN + 400 + 2 * 20_000);
    arm = bench.from_truth(1, 0, glo_start, 1);
    lmk_track_bench::place_epoch(arm, 400);
    bench.arm_slot(13, arm);
    gps_arm = bench.from_truth(0, 1, glo_start / 2, 1);
    lmk_track_bench::place_epoch(gps_arm, longint'(tic / 4) - (glo_start / 2) * BLOCK_LEN - 2 * 10_000);
    bench.arm_slot(26, gps_arm);
    bench.periodic_tic(tic, 40_000, 1);
    while (env.fe.strobes < tic + 1_000) env.wait_cycles(500);
    env.host.write(R_TIC_CTRL, 32'h0);
    while (env.fe.strobes < tic + 30_000) env.wait_cycles(2000);
    bench.finish(observed);

    foreach (observed[o])
      if (observed[o].kind == REC_DUMP && observed[o].sample_time == 48'(tic)) coincide = 1;
    if (!coincide) bench.fail("no dump on the TIC sample");
    if (bench.model.expect_meas[13].size() != 1 || bench.model.expect_meas[26].size() != 1)
      bench.fail("the model did not latch both slots");
  endtask

  // GLONASS BAND EDGE
  static task track_glo_edge(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    longint glo_start;

    void'(bench.add_glo(-7, 333.3, -4500.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    for (int a = 0; a < NUM_ANT; a++) begin
      lmk_track_arm_t arm = bench.from_truth(0, a, glo_start, a + 1);
      if ($signed(arm.carr_rate) >= 0) bench.fail("carrier rate of channel -7 is not negative");
      arm.wipe = a[0];
      bench.arm_slot(a * 13, arm);
    end
    while (env.fe.strobes < glo_start * 128 + 11 * 20_000) env.wait_cycles(2000);
    bench.finish(observed);
    for (int a = 0; a < NUM_ANT; a++)
      if (bench.count_dumps(observed, a * 13) == 0) bench.fail($sformatf("slot %0d wrote no dump", a * 13));
  endtask

  // HOST WORDS OF AN IDLE SLOT
  // Every writable word of every slot must read back as written, first with the scrubber at its
  // reset setting and then with it off.
  static task track_words(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    bit [63:0] value;
    bit [63:0] readback;
    int unsigned wrong[2] = '{0, 0};
    bench.setup();
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) env.host.write(R_SCRUB_CTRL, 32'h0);
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        for (int w = 0; w < 5; w++) begin
          value = {$urandom, $urandom};
          if (w == 0) value[63:34] = '0;
          env.host.write_word(slot, w, value);
          env.host.read_word(slot, w, readback);
          if (readback != value) begin
            wrong[pass]++;
            if (wrong[pass] <= 4)
              $display("%s: scrubber %s, slot %0d word %0d at cycle %0d: wrote %h, read %h", name,
                       pass ? "off" : "on", slot, w, env.cycle(), value, readback);
          end
        end
      end
    end
    $display("%s: %0d of 240 words wrong with the scrubber on, %0d with it off", name, wrong[0], wrong[1]);
    if (wrong[0] + wrong[1] > 0)
      bench.fail($sformatf("%0d host words read back altered", wrong[0] + wrong[1]));
  endtask

  // LIFECYCLE
  static task track_lifecycle(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_track_arm_t arm;
    bit [1:0] resp;
    int unsigned status_count = 0;

    void'(bench.add_gps(8, 0.0, 0.0));
    void'(bench.add_glo(2, 0.0, 0.0));
    bench.setup();

    // Arms too close to the newest block are refused
    arm = bench.from_truth(1, 0, bench.block_ahead(BAND_GLO, 1), 1);
    bench.arm_slot(4, arm, 1'b0);
    arm = bench.from_truth(0, 0, bench.block_ahead(BAND_GPS, 0), 1);
    bench.arm_slot(5, arm, 1'b0);

    // Invalid parameters are refused
    arm = bench.from_truth(0, 0, bench.block_ahead(BAND_GPS, 6), 1);
    arm.prn = 38;
    bench.arm_slot(6, arm, 1'b0);
    arm = bench.from_truth(1, 0, bench.block_ahead(BAND_GLO, 12), 4, 4);
    bench.arm_slot(7, arm, 1'b0);

    // Disable mid-integration, then arm again
    arm = bench.from_truth(1, 1, bench.block_ahead(BAND_GLO, 12), 10, 5);
    bench.arm_slot(18, arm);
    arm = bench.from_truth(0, 2, bench.block_ahead(BAND_GPS, 6), 10, 5);
    bench.arm_slot(31, arm);
    env.wait_cycles(80_000 * 3 + 30_000);
    env.host.disable_slot(18, resp);
    bench.model.disable_slot(18, env.axil.last_b_cycle);
    if (resp != RESP_OKAY) bench.fail($sformatf("disable of slot 18 answered %0d", resp));
    env.wait_cycles(7_000);
    env.host.disable_slot(31, resp);
    bench.model.disable_slot(31, env.axil.last_b_cycle);
    env.wait_cycles(3_000);

    // A disable of an idle slot does nothing
    env.host.disable_slot(40, resp);
    bench.model.disable_slot(40, env.axil.last_b_cycle);
    arm = bench.from_truth(1, 3, bench.block_ahead(BAND_GLO, 12), 2);
    bench.arm_slot(18, arm);
    env.wait_cycles(80_000 * 4);
    bench.finish(observed);
    if (bench.count_dumps(observed, 18) == 0) bench.fail("slot 18 wrote no dump after it was armed again");

    foreach (observed[o]) begin
      if (observed[o].kind == REC_STATUS) begin
        status_count++;
        if (observed[o].aux != STATUS_DISABLED)
          bench.fail($sformatf("slot %0d status %0d", observed[o].slot, observed[o].aux));
      end
    end
    if (status_count != 2) bench.fail($sformatf("%0d status records, expected 2", status_count));
  endtask

  // CODE STEPS ACROSS THE WRAP
  // The epoch sample's fraction is known, so a step just larger than it borrows into the epoch
  // count and one no larger does not. Positive steps are added beside them.
  static task track_code_steps(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_rec dumps[$];
    lmk_track_arm_t arms[8];
    int slots[8] = '{2, 3, 16, 17, 30, 31, 44, 45};
    longint glo_start;
    longint gps_start;

    void'(bench.add_gps(23, 0.0, 0.0));
    void'(bench.add_glo(-4, 0.0, 0.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    gps_start = bench.block_ahead(BAND_GPS, 6);
    foreach (slots[k]) begin
      arms[k] = bench.from_truth(k % 2, k % 4, (k % 2) ? glo_start : gps_start, 1);
      bench.arm_slot(slots[k], arms[k]);
    end
    env.wait_cycles(20_000);

    foreach (slots[k]) begin
      lmk_model_slot slot = bench.model.slots[slots[k]];
      int unsigned length = slot.code_length();
      bit [31:0] target = slot.last_raised + 4;
      longint pos0 = lmk_track_bench::position(length, arms[k].epoch, arms[k].chip, arms[k].frac);
      longint goal = (longint'(target) * length) <<< 32;
      longint steps = (goal - pos0 + longint'(arms[k].code_rate) - 1) / longint'(arms[k].code_rate);
      longint frac = pos0 + steps * longint'(arms[k].code_rate) - goal;  // fraction at the epoch sample
      longint units = frac >>> 17;
      bit signed [15:0] code_step;
      bit accepted;
      case (k / 2)
        0: code_step = -16'(units + 1);      // borrows by less than one unit
        1: code_step = -16'(units);          // lands on or just past the boundary
        2: code_step = 16'sd32767;
        default: code_step = 16'sd1;
      endcase
      bench.commit_rate(slots[k], slot.carr_rate, slot.code_rate, 16'sd0, code_step, target, accepted);
      if (!accepted) bench.fail($sformatf("slot %0d rate commit refused", slots[k]));
    end
    while (env.fe.strobes < glo_start * 128 + 8 * 40_000) env.wait_cycles(2000);
    bench.finish(observed);

    if (bench.model.borrows[BAND_GPS] == 0 || bench.model.borrows[BAND_GLO] == 0)
      bench.fail($sformatf("code steps borrowed from the epoch count %0d times (GPS) and %0d (GLONASS)",
                           bench.model.borrows[BAND_GPS], bench.model.borrows[BAND_GLO]));

    // No dump may follow another within half an epoch
    foreach (slots[k]) begin
      int unsigned d = (arms[k].band == BAND_GPS) ? 4 : 2;
      lmk_track_bench::dumps_of(observed, slots[k], dumps);
      for (int i = 1; i < dumps.size(); i++)
        if (dumps[i].sample_time - dumps[i-1].sample_time < 20_000)
          bench.fail($sformatf("slot %0d: dumps %0d input samples apart", slots[k],
                               dumps[i].sample_time - dumps[i-1].sample_time));
    end
  endtask

endclass
