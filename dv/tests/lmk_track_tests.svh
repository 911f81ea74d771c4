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

// Accepted commit and the outcome the test expects: 0 applied on target, 1 late, 2 left to the model
typedef struct {
  int unsigned     slot;
  bit              rate;
  longint unsigned b_cycle;
  bit [31:0]       target;
  int              expect_late;
} lmk_track_commit_t;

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
  lmk_track_commit_t   commits[$];
  int unsigned         counted_errors[int];   // error codes checked by the test, not the scoreboard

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
  // sum of its frequency word from input sample 0. A test that has reset the block itself, with
  // the strobes held off from inside that reset, passes do_reset clear.
  task setup(bit with_noise = 1'b1, bit do_reset = 1'b1);
    bit [15:0] base;
    env.fe.period = 32'hFFFF_FFFF;
    env.gen.noise_on = with_noise;
    env.fe.add_listener(listener);
    if (do_reset) env.reset(10);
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
    if (counted_errors.size() == 0) sb.check(model, observed, settle);
    else begin
      lmk_model_rec kept[$];
      foreach (counted_errors[code]) counted_errors[code] = 0;
      foreach (observed[o]) begin
        if (o > 0 && observed[o].seq != observed[o-1].seq + 1)
          fail($sformatf("sequence gap at ring record %0d: %0d after %0d", o, observed[o].seq,
                         observed[o-1].seq));
        if (observed[o].kind == REC_ERROR && counted_errors.exists(int'(observed[o].aux)))
          counted_errors[int'(observed[o].aux)] += observed[o].word[0];
        else kept.push_back(observed[o]);
      end
      sb.check(model, kept, settle, 1'b1);
    end
    foreach (sb.messages[m]) fail(sb.messages[m]);
    // Late events of one phase may share a pulse, and so one count in the error records
    begin
      int unsigned late_pulses = 0;
      int unsigned phases[longint];
      foreach (observed[o])
        if (observed[o].kind == REC_ERROR && observed[o].aux == ERR_LATE_UPDATE) late_pulses += observed[o].word[0];
      foreach (model.outcomes[u])
        if (model.outcomes[u].late)
          phases[longint'(model.outcomes[u].round_start) * 4 + model.outcomes[u].slot / NUM_ENGINE] = 1;
      if (late_pulses > model.late_total || late_pulses < phases.size())
        fail($sformatf("error records report %0d late pulses, the model %0d late updates in %0d phases",
                       late_pulses, model.late_total, phases.size()));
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

  // ROUND TIMING
  // The model knows every round begun so far. Later rounds follow every 256 cycles while the
  // strobe is nominal.
  function longint unsigned next_round_cycle(int unsigned offset, int unsigned margin);
    longint unsigned start = model.rounds[$].start;
    longint unsigned t = env.cycle() + margin;
    if (t < start + offset) return start + offset;
    return t + (ROUND_CYCLES - (t - start - offset) % ROUND_CYCLES) % ROUND_CYCLES;
  endfunction

  // Reads RING_OVERRUNS and the interrupt state where the model puts no overrun near the reads,
  // so all of them must show the model's count before the returned cycle.
  task read_overrun_state(output bit [31:0] count, output bit [31:0] status,
                          output bit [31:0] lines, output bit line, output longint unsigned cycle);
    bit [1:0] resp;
    for (int tries = 0; ; tries++) begin
      longint unsigned next_sample;
      longint unsigned next_done;
      bit near = 0;
      model.advance(env.cycle());
      cycle = env.cycle();
      next_sample = model.samples <= lmk_model_dfe::GLO_DONE_OFFSET ? lmk_model_dfe::GLO_DONE_OFFSET
                  : lmk_model_dfe::GLO_DONE_OFFSET + (model.samples - lmk_model_dfe::GLO_DONE_OFFSET + 127) / 128 * 128;
      next_done = model.last_strobe + 2 * (next_sample - (model.samples - 1)) + lmk_model_dfe::DONE_DELAY;
      foreach (model.overrun_cycles[o]) if (model.overrun_cycles[o] + 32 >= cycle) near = 1;
      if (!near && next_done > cycle + 100) break;
      if (tries == 64) begin
        fail("no quiet cycle to read the overrun state");
        break;
      end
      env.wait_cycles(16);
    end
    env.axil.read(R_RING_OVERRUNS, count, resp);
    env.host.read(R_IRQ_STATUS, status);
    env.host.read(R_IRQ_LINES, lines);
    line = env.tb.irq[3];
    if (env.cycle() > cycle + 90) fail($sformatf("overrun state read over %0d cycles", env.cycle() - cycle));
  endtask

  // Round that processes the block holding the epoch sample of a target, from the slot's state at
  // its next block. The code rate must not change before the target.
  function longint unsigned epoch_round(int unsigned index, bit [31:0] target);
    lmk_model_slot slot = model.slots[index];
    int unsigned length = slot.code_length();
    longint first = slot.next_block * BLOCK_LEN;
    longint pos = position(length, slot.epoch, slot.chip, slot.frac);
    longint goal = (longint'(target) * length) <<< 32;
    longint n = first;
    longint block;
    if (goal > pos) n += (goal - pos + longint'(slot.code_rate) - 1) / longint'(slot.code_rate);
    block = n / BLOCK_LEN;
    return model.predict_round((slot.band == BAND_GLO) ? block : 2 * block + 1);
  endfunction

  // STAGING AND COMMITS AT A CHOSEN CYCLE
  task stage_rate(lmk_ctx_pkg::ctx_rate_a_t rate_a, lmk_ctx_pkg::ctx_rate_b_t rate_b);
    env.host.write(R_RATE_CARR, rate_a.carr_rate);
    env.host.write(R_RATE_CODE, rate_a.code_rate);
    env.host.write(R_RATE_STEPS, {rate_b.code_step, rate_b.carr_step});
    env.host.write(R_RATE_TARGET, rate_b.target);
  endtask

  task stage_mode(lmk_ctx_pkg::ctx_mode_t mode);
    env.host.write(R_MODE_FIELDS, mode[31:0]);
    env.host.write(R_MODE_TARGET, mode.target);
  endtask

  // Commit from the staging registers, issued on the given cycle
  task commit_at(int unsigned slot, bit rate, longint unsigned issue,
                 lmk_ctx_pkg::ctx_rate_a_t rate_a, lmk_ctx_pkg::ctx_rate_b_t rate_b,
                 lmk_ctx_pkg::ctx_mode_t mode, int expect_late, output bit accepted);
    bit [1:0] resp;
    lmk_track_commit_t entry;
    if (env.cycle() < issue) env.wait_cycles(int'(issue - env.cycle()));
    env.axil.write(env.host.slot_addr(slot, 32'(R_SLOT_CTRL)), rate ? 32'h4 : 32'h8, resp);
    accepted = record_commit(slot, rate, resp, env.axil.last_b_cycle, rate_a, rate_b, mode);
    if (accepted) begin
      entry.slot = slot;
      entry.rate = rate;
      entry.b_cycle = env.axil.last_b_cycle;
      entry.target = rate ? rate_b.target : mode.target;
      entry.expect_late = expect_late;
      commits.push_back(entry);
    end
  endtask

  // Every accepted commit must end exactly once in the model, on its target or as late, and as
  // the test expected where it did
  function void check_outcomes(output int unsigned applied, output int unsigned dropped);
    applied = 0;
    dropped = 0;
    foreach (commits[c]) begin
      int found[$];
      lmk_model_outcome_t outcome;
      found = model.outcomes.find_index() with (item.slot == commits[c].slot &&
                                                item.rate == commits[c].rate &&
                                                item.commit_cycle == commits[c].b_cycle);
      if (found.size() != 1) begin
        fail($sformatf("slot %0d %s commit answered on cycle %0d for epoch %0d ended %0d times",
                       commits[c].slot, commits[c].rate ? "rate" : "mode", commits[c].b_cycle,
                       commits[c].target, found.size()));
        continue;
      end
      outcome = model.outcomes[found[0]];
      if (outcome.late) dropped++;
      else applied++;
      if (!outcome.late && outcome.epoch != commits[c].target)
        fail($sformatf("slot %0d %s update for epoch %0d applied on epoch %0d", commits[c].slot,
                       commits[c].rate ? "rate" : "mode", commits[c].target, outcome.epoch));
      if (commits[c].expect_late != 2 && outcome.late != commits[c].expect_late[0])
        fail($sformatf("slot %0d %s commit answered on cycle %0d for epoch %0d: model %s, expected %s",
                       commits[c].slot, commits[c].rate ? "rate" : "mode", commits[c].b_cycle,
                       commits[c].target, outcome.late ? "late" : "applied",
                       commits[c].expect_late ? "late" : "applied"));
    end
    if (model.outcomes.size() != commits.size())
      fail($sformatf("the model ended %0d updates for %0d accepted commits", model.outcomes.size(),
                     commits.size()));
  endfunction

  // No channel pending, late flags and the counter as the model has them
  task check_channels(int slots[$]);
    bit [31:0] value;
    foreach (slots[k]) begin
      lmk_model_slot slot = model.slots[slots[k]];
      env.host.read(env.host.slot_addr(slots[k], 32'(R_SLOT_STATUS)), value);
      if (value[7:6] != 2'b00)
        fail($sformatf("slot %0d STATUS %h: an update is still pending", slots[k], value));
      env.host.read(env.host.slot_addr(slots[k], 32'(R_SLOT_FLAGS)), value);
      if (value[2:1] != {slot.mode_late, slot.rate_late} || value[3])
        fail($sformatf("slot %0d FLAGS %h, model rate late %0d mode late %0d", slots[k], value,
                       slot.rate_late, slot.mode_late));
    end
    env.host.read(R_LATE_UPDATES, value);
    if (value != 32'(model.late_total))
      fail($sformatf("LATE_UPDATES %0d, model %0d", value, model.late_total));
  endtask

endclass

// Bit-sync words of a slot after one more of its dumps, as the model has them
typedef struct {
  longint unsigned done;           // end of the phase that processed the dump's block
  bit [31:0]       word[4];
} lmk_bsync_snap_t;

typedef struct {
  int unsigned     slot;
  int unsigned     word;
  longint unsigned ar_cycle;
  longint unsigned r_cycle;
  bit [31:0]       value;
  bit [1:0]        resp;
} lmk_bsync_read_t;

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
      "track_dr1_offsets":  track_dr1_offsets(env, name);
      "track_dr5_overrun":  track_dr5_overrun(env, name);
      "track_pending_read": track_pending_read(env, name);
      "track_bsync_reads":  track_bsync_reads(env, name);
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
  // Each slot takes one commit per epoch, rate and mode in turn, for the next epoch whose round
  // can still be reached. The write response is aimed at cycle 190 or 191 of the round before the
  // one that processes the target, with the latency that the slot's last commit of the same
  // channel took. A miss is retried on a later epoch with the corrected latency.
  static task track_update_epoch(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    int slots[8] = '{0, 1, 14, 15, 28, 29, 42, 43};   // phases 0 to 3, GPS and GLONASS
    lmk_track_arm_t arms[8];
    longint glo_start;
    longint gps_start;
    longint unsigned first_epoch;
    int unsigned hits[int];
    bit [1:0] covered[8];             // by phase and band, bit 0 for cycle 190 and bit 1 for 191
    bit [1:0] channels[8];            // channels that reached cycle 190 or 191
    int unsigned attempts[8];
    int unsigned max_attempts = 10;
    bit next_rate[8];
    bit [31:0] last_target[8];
    longint latency[8][2];
    bit latency_known[8][2];
    int unsigned applied;
    int unsigned dropped;

    void'(bench.add_gps(19, 10.0, 500.0));
    void'(bench.add_glo(5, 275.0, -500.0));
    env.max_cycles = 3_000_000;
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    gps_start = bench.block_ahead(BAND_GPS, 6);

    // First epochs an eighth of a millisecond apart, so the commits of different slots never meet
    first_epoch = glo_start * 128 + 4_000;
    foreach (slots[k]) begin
      int unsigned d = (k % 2) ? 2 : 4;
      longint start = (k % 2) ? glo_start : gps_start;
      arms[k] = bench.from_truth(k % 2, k % 4, start, 1);
      lmk_track_bench::place_epoch(arms[k], longint'(first_epoch + 5_000 * k) / d - start * BLOCK_LEN);
      bench.arm_slot(slots[k], arms[k]);
      last_target[k] = arms[k].epoch + 1;
      next_rate[k] = k % 2;
      covered[k] = 2'b00;
      channels[k] = 2'b00;
      attempts[k] = 0;
      latency[k] = '{12, 12};
      latency_known[k] = '{0, 0};
    end
    while (env.fe.strobes < first_epoch + 40_000) env.wait_cycles(2000);

    forever begin
      int pick = -1;
      longint unsigned pick_want;
      longint unsigned pick_round;
      bit [31:0] pick_target;
      int unsigned pick_aim;

      // Earliest reachable target among the pairs not yet covered
      bench.model.advance(env.cycle());
      foreach (slots[k]) begin
        int unsigned aim;
        bit [31:0] target = last_target[k] + 1;
        longint unsigned round;
        if (covered[k] == 2'b11 || attempts[k] >= max_attempts) continue;
        aim = covered[k][0] ? 191 : covered[k][1] ? 190 : 190 + attempts[k] % 2;
        if ($signed(target - bench.model.slots[slots[k]].last_raised) <= 0)
          target = bench.model.slots[slots[k]].last_raised + 1;
        forever begin
          round = bench.epoch_round(slots[k], target);
          if (round - ROUND_CYCLES + aim > env.cycle() + 300) break;
          target++;
        end
        if (pick < 0 || round - ROUND_CYCLES + aim < pick_want) begin
          pick = k;
          pick_round = round;
          pick_want = round - ROUND_CYCLES + aim;
          pick_target = target;
          pick_aim = aim;
        end
      end
      if (pick < 0) break;

      begin
        int k = pick;
        lmk_model_slot slot = bench.model.slots[slots[k]];
        bit rate = next_rate[k];
        longint unsigned issue;
        longint unsigned taken;
        int round_cycle;
        bit accepted;
        lmk_ctx_pkg::ctx_rate_a_t rate_a;
        lmk_ctx_pkg::ctx_rate_b_t rate_b;
        lmk_ctx_pkg::ctx_mode_t mode = '0;

        attempts[k]++;
        last_target[k] = pick_target;
        rate_a.carr_rate = slot.carr_rate + 32'd1000;
        rate_a.code_rate = slot.code_rate;
        rate_b.target = pick_target;
        rate_b.carr_step = 16'h0100;
        rate_b.code_step = 16'h0;
        mode.target = pick_target;
        mode.int_len = 1;
        mode.spacing = 3'(attempts[k]);
        mode.profile = 3'(k + attempts[k]);

        // Untried channels start from the latency of any channel of the slot
        if (!latency_known[k][rate] && latency_known[k][!rate]) latency[k][rate] = latency[k][!rate];
        env.wait_cycles(int'(pick_want - 200 - env.cycle()));
        if (rate) bench.stage_rate(rate_a, rate_b);
        else bench.stage_mode(mode);
        issue = pick_want - latency[k][rate];
        if (env.cycle() >= issue) begin
          $display("%s: slot %0d commit for epoch %0d left out, staging ended on cycle %0d after %0d",
                   name, slots[k], pick_target, env.cycle(), issue);
          continue;
        end
        bench.commit_at(slots[k], rate, issue, rate_a, rate_b, mode, 2, accepted);
        taken = env.axil.last_b_cycle - issue;
        round_cycle = int'(longint'(env.axil.last_b_cycle) - longint'(pick_round) + ROUND_CYCLES);
        hits[round_cycle]++;
        if (!accepted) begin
          bench.fail($sformatf("slot %0d %s commit for epoch %0d refused", slots[k],
                               rate ? "rate" : "mode", pick_target));
          continue;
        end
        // The copy of the round before the target's round decides
        bench.commits[$].expect_late = (round_cycle > int'(COPY_CYCLE)) ? 1 : 0;
        $display("%s: slot %0d %s commit for epoch %0d, aimed at %0d, answered on cycle %0d after %0d cycles",
                 name, slots[k], rate ? "rate" : "mode", pick_target, pick_aim, round_cycle, taken);
        if (round_cycle == 190 || round_cycle == 191) begin
          covered[k][round_cycle - 190] = 1'b1;
          channels[k][rate] = 1'b1;
        end
        latency[k][rate] = longint'(taken);
        latency_known[k][rate] = 1'b1;
        next_rate[k] = !rate;
      end
    end
    env.wait_cycles(4 * ROUND_CYCLES);
    bench.finish(observed);
    bench.check_outcomes(applied, dropped);

    foreach (hits[c]) $display("%s: %0d commits answered on cycle %0d of the round", name, hits[c], c);
    foreach (covered[c]) begin
      $display("%s: phase %0d %s covered %b in %0d attempts, channels %b", name, c / 2,
               c % 2 ? "GLONASS" : "GPS", covered[c], attempts[c], channels[c]);
      if (covered[c] != 2'b11)
        bench.fail($sformatf("phase %0d %s: commits on round cycles 190 and 191 covered %b after %0d attempts",
                             c / 2, c % 2 ? "GLONASS" : "GPS", covered[c], attempts[c]));
    end
    if (bench.model.late_total == 0) bench.fail("no update was late, so the cycle 191 case is not exercised");
    $display("%s: %0d updates applied on target, %0d late", name, applied, dropped);
  endtask

  // DR-1: COMMITS AND HOST WORDS AT EVERY ROUND OFFSET
  // Step i issues a commit on round cycle i and, one round later, the low half of an idle slot's
  // word on the same round cycle. A commit goes to a channel whose next epoch is processed within
  // forty rounds, for an update that the copy may or may not catch, or else to one that is
  // certainly late, so channels come free again quickly.
  static task track_dr1_offsets(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    int running[$];
    int idle[$];
    longint glo_start;
    longint gps_start;
    longint unsigned first_epoch;
    longint unsigned free_after[NUM_SLOT][2];
    bit [63:0] written[int];
    bit [255:0] offsets = '0;
    int unsigned kinds[3] = '{0, 0, 0};   // near target, far target, certainly late
    int unsigned wrong_words = 0;
    int unsigned bvalid_cycles[int];
    int unsigned applied;
    int unsigned dropped;

    void'(bench.add_gps(14, 500.0, -1500.0));
    void'(bench.add_glo(-5, 120.0, 2000.0));
    env.max_cycles = 3_000_000;
    bench.setup();
    env.host.write(R_SCRUB_CTRL, {16'd16, 15'h0, 1'b1});
    glo_start = bench.block_ahead(BAND_GLO, 48);
    gps_start = bench.block_ahead(BAND_GPS, 24);
    first_epoch = glo_start * 128 + 4_000;

    // Running slots on engines 0, 3, 6 and 9 of every phase, the other slots idle
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (s % 3 == 0) running.push_back(s);
      else idle.push_back(s);
    end
    foreach (running[k]) begin
      int unsigned band = (k / 2) % 2;
      int unsigned d = band ? 2 : 4;
      longint start = band ? glo_start : gps_start;
      lmk_track_arm_t arm = bench.from_truth(band, k % 4, start, 1);
      lmk_track_bench::place_epoch(arm, longint'(first_epoch + 2_500 * k) / d - start * BLOCK_LEN);
      bench.arm_slot(running[k], arm);
      free_after[running[k]] = '{0, 0};
    end
    while (env.fe.strobes < first_epoch + 40_000) env.wait_cycles(2000);

    for (int i = 0; i < ROUND_CYCLES; i++) begin
      int pick = -1;
      bit pick_rate;
      bit [31:0] pick_target;
      longint unsigned pick_round;
      int kind;
      longint unsigned issue;
      bit accepted;
      lmk_ctx_pkg::ctx_rate_a_t rate_a;
      lmk_ctx_pkg::ctx_rate_b_t rate_b;
      lmk_ctx_pkg::ctx_mode_t mode = '0;

      // Channel choice
      kind = -1;
      bench.model.advance(env.cycle());
      for (int j = 0; j < 2 * running.size() && kind != 0; j++) begin
        int s = running[(i + j / 2) % running.size()];
        bit rate = (i + j) % 2;
        lmk_model_slot slot = bench.model.slots[s];
        bit pending = rate ? (slot.rate_commits.size() % 2 != slot.rate_applied)
                           : (slot.mode_commits.size() % 2 != slot.mode_applied);
        longint unsigned round;
        if (pending || env.cycle() < free_after[s][rate] || slot.state != SLOT_RUNNING) continue;
        if (env.cycle() < slot.applied_change[rate ? 0 : 1] + 2 * ROUND_CYCLES) continue;
        round = bench.epoch_round(s, slot.last_raised + 1);
        if (round > env.cycle() + 200 && round < env.cycle() + 40 * ROUND_CYCLES) begin
          pick = s;
          pick_rate = rate;
          pick_target = slot.last_raised + 1;
          pick_round = round;
          kind = 0;
        end else if (pick < 0) begin
          pick = s;
          pick_rate = rate;
          pick_target = (i % 8 == 7 && round > env.cycle() + 40 * ROUND_CYCLES) ? slot.last_raised + 1
                                                                                 : slot.last_raised;
          pick_round = round;
          kind = (pick_target == slot.last_raised) ? 2 : 1;
        end
      end
      if (pick < 0) begin
        bench.fail($sformatf("step %0d: no free channel", i));
        env.wait_cycles(ROUND_CYCLES);
        continue;
      end
      kinds[kind]++;

      // Commit on round cycle i
      begin
        lmk_model_slot slot = bench.model.slots[pick];
        rate_a.carr_rate = slot.carr_rate + 32'($urandom_range(2000)) - 32'd1000;
        rate_a.code_rate = slot.code_rate;
        rate_b.target = pick_target;
        rate_b.carr_step = 16'($urandom);
        rate_b.code_step = 16'h0;
        mode.target = pick_target;
        mode.int_len = 1;
        mode.spacing = 3'($urandom);
        mode.profile = 3'($urandom);
        mode.wipe = slot.band == BAND_GLO && $urandom_range(1);
      end
      if (pick_rate) bench.stage_rate(rate_a, rate_b);
      else bench.stage_mode(mode);
      issue = bench.next_round_cycle(i, 2);
      offsets[int'((issue - bench.model.round_of(issue)) % ROUND_CYCLES)] = 1'b1;
      bench.commit_at(pick, pick_rate, issue, rate_a, rate_b, mode, kind == 2 ? 1 : 2, accepted);
      if (!accepted) bench.fail($sformatf("step %0d: slot %0d %s commit refused", i, pick,
                                          pick_rate ? "rate" : "mode"));
      else if (kind != 2)
        bench.commits[$].expect_late = (env.axil.last_b_cycle + ROUND_CYCLES > pick_round + COPY_CYCLE) ? 1 : 0;
      bvalid_cycles[int'(env.axil.last_b_cycle - bench.model.round_of(env.axil.last_b_cycle))]++;
      free_after[pick][pick_rate] = env.axil.last_b_cycle + 2 * ROUND_CYCLES;

      // Idle slot word, low half on round cycle i
      begin
        int q = idle[i % idle.size()];
        int w = (i / idle.size() + i) % 5;
        bit [63:0] value = {$urandom, $urandom};
        bit [63:0] readback;
        bit [1:0] resp_lo;
        bit [1:0] resp_hi;
        if (w == 0) value[63:34] = '0;
        issue = bench.next_round_cycle(i, 2);
        env.wait_cycles(int'(issue - env.cycle()));
        env.axil.write(env.host.slot_addr(q, 8 * w), value[31:0], resp_lo);
        env.axil.write(env.host.slot_addr(q, 8 * w + 4), value[63:32], resp_hi);
        if ((resp_lo | resp_hi) != RESP_OKAY)
          bench.fail($sformatf("slot %0d word %0d write answered %0d %0d", q, w, resp_lo, resp_hi));
        bench.model.write_word(q, w, value);
        written[q * 8 + w] = value;
        env.host.read_word(q, w, readback);
        if (readback != value) begin
          wrong_words++;
          bench.fail($sformatf("step %0d: idle slot %0d word %0d reads %h after a write of %h", i, q,
                               w, readback, value));
        end
      end
    end

    // Every word again after the scrubber has passed it
    env.wait_cycles(8 * ROUND_CYCLES);
    foreach (written[key]) begin
      bit [63:0] readback;
      env.host.read_word(key / 8, key % 8, readback);
      if (readback != written[key]) begin
        wrong_words++;
        bench.fail($sformatf("idle slot %0d word %0d reads %h at the end, written %h", key / 8,
                             key % 8, readback, written[key]));
      end
    end

    // Until the last target has passed
    for (int t = 0; t < 60 && bench.model.outcomes.size() < bench.commits.size(); t++)
      env.wait_cycles(2000);
    env.wait_cycles(4 * ROUND_CYCLES);
    bench.finish(observed);
    bench.check_outcomes(applied, dropped);
    bench.check_channels(running);
    if (offsets != '1)
      bench.fail($sformatf("commits issued on %0d of the 256 round offsets", $countones(offsets)));
    foreach (bvalid_cycles[c])
      if (c >= 186 && c <= 194) $display("%s: %0d commits answered on round cycle %0d", name, bvalid_cycles[c], c);
    $display("%s: %0d commits (%0d near targets, %0d far, %0d certainly late), %0d applied on target, %0d late",
             name, bench.commits.size(), kinds[0], kinds[1], kinds[2], applied, dropped);
    $display("%s: %0d idle words written, %0d read back wrong", name, written.size(), wrong_words);
    if (applied == 0 || dropped == 0) bench.fail("updates were not both applied and late");
  endtask

  // DR-5: STROBE STUCK HIGH
  // One burst shifts the rounds against the completions without passing over a block. Three more
  // make a completion pass over a waiting block. Ring overrun records are summed here instead of
  // in the scoreboard, whose comparison of the slot streams stays bit-exact through the skip.
  static task track_dr5_overrun(lmk_env env, string name);
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_rec dumps[$];
    int slots[8] = '{1, 7, 13, 19, 25, 31, 37, 43};
    int unsigned lengths[8] = '{1, 1, 2, 2, 1, 3, 1, 1};
    lmk_track_arm_t arms[8];
    longint glo_start;
    longint gps_start;
    longint unsigned stuck_sample;
    longint unsigned read_cycle;
    longint unsigned settle_cycle;
    bit [31:0] value;
    bit [31:0] irq_status;
    bit [31:0] irq_lines;
    bit irq_line;
    bit accepted;
    int unsigned expected;
    int unsigned first_waits;

    void'(bench.add_gps(6, 250.0, 900.0));
    void'(bench.add_glo(3, 80.0, -1200.0));
    env.max_cycles = 3_000_000;
    bench.setup();
    bench.counted_errors[int'(ERR_RING_OVERRUN)] = 0;
    env.host.write(R_IRQ_STATUS, 32'h7FFF);
    env.host.write(R_IRQ_ENABLE, 32'(1) << lmk_reg_pkg::IRQ_OVERRUN_LSB);
    glo_start = bench.block_ahead(BAND_GLO, 12);
    gps_start = bench.block_ahead(BAND_GPS, 6);
    foreach (slots[k]) begin
      arms[k] = bench.from_truth(k % 2, k % 4, (k % 2) ? glo_start : gps_start, lengths[k],
                                 lengths[k] > 2 ? 1 : 0);
      bench.arm_slot(slots[k], arms[k]);
    end
    while (env.fe.strobes < glo_start * 128 + 3 * 40_000) env.wait_cycles(2000);

    // Before the event
    env.host.read(R_RING_OVERRUNS, value);
    if (value != 0 || bench.model.overruns != 0)
      bench.fail($sformatf("RING_OVERRUNS %0d and %0d in the model before the stuck strobe", value,
                           bench.model.overruns));
    if (env.tb.irq[3]) bench.fail("error line high before the stuck strobe");

    // Updates in flight across the event
    bench.model.advance(env.cycle());
    begin
      lmk_model_slot slot = bench.model.slots[slots[0]];
      lmk_ctx_pkg::ctx_mode_t mode = '0;
      bench.commit_rate(slots[0], slot.carr_rate + 32'd500, slot.code_rate, 16'sh0200, 16'sd0,
                        slot.last_raised + 2, accepted);
      if (!accepted) bench.fail($sformatf("slot %0d rate commit refused", slots[0]));
      slot = bench.model.slots[slots[1]];
      mode.target = slot.last_raised + 1;
      mode.int_len = 1;
      mode.spacing = 3'd2;
      mode.profile = 3'd5;
      bench.commit_mode(slots[1], mode, accepted);
      if (!accepted) bench.fail($sformatf("slot %0d mode commit refused", slots[1]));
    end

    // The event, in the middle of a round
    env.wait_cycles(int'(bench.next_round_cycle(100, 2) - env.cycle()));
    stuck_sample = env.fe.strobes;
    env.fe.stick(70);
    env.wait_cycles(2000);
    bench.read_overrun_state(value, irq_status, irq_lines, irq_line, read_cycle);
    expected = bench.model.overruns_before(read_cycle);
    first_waits = bench.model.waits;
    $display("%s: RING_OVERRUNS %0d on cycle %0d, model %0d; %0d rounds queued", name, value,
             read_cycle, expected, first_waits);
    if (first_waits == 0) bench.fail("the stuck strobe shifted no round against the completions");
    check_overrun_state(bench, "after one burst", expected, value, irq_status, irq_lines, irq_line);

    // Three more events, until the rounds lag the blocks by more than one block
    for (int e = 0; e < 3; e++) begin
      env.wait_cycles(int'(bench.next_round_cycle(100, 600) - env.cycle()));
      env.fe.stick(70);
    end
    while (env.fe.strobes < stuck_sample + 7 * 40_000) env.wait_cycles(2000);
    bench.read_overrun_state(value, irq_status, irq_lines, irq_line, read_cycle);
    expected = bench.model.overruns_before(read_cycle);
    check_overrun_state(bench, "after four bursts", expected, value, irq_status, irq_lines, irq_line);
    if (bench.model.overruns == 0) bench.fail("the four bursts passed over no block in the model");
    settle_cycle = env.cycle();
    bench.finish(observed);

    // Error records
    if (bench.model.overruns != bench.model.overruns_before(settle_cycle))
      bench.fail("an overrun lies too close to the end for its record");
    if (bench.counted_errors[int'(ERR_RING_OVERRUN)] != bench.model.overruns)
      bench.fail($sformatf("overrun error records stand for %0d overruns, model %0d",
                           bench.counted_errors[int'(ERR_RING_OVERRUN)], bench.model.overruns));
    $display("%s: %0d overruns in the model, %0d in error records, %0d in the register; %0d rounds queued; %0d skips",
             name, bench.model.overruns, bench.counted_errors[int'(ERR_RING_OVERRUN)], value,
             bench.model.waits, bench.model.skips);

    // Dumps after the event, straight from the rules of the tracking path
    foreach (slots[k]) begin
      int unsigned length = (arms[k].band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
      int unsigned d = (arms[k].band == BAND_GPS) ? 4 : 2;
      real per_epoch = real'(length) * 4294967296.0 / real'(arms[k].code_rate) * d;
      int skips = bench.model.skip_samples[slots[k]].size();
      longint unsigned skip_sample = skips > 0 ? bench.model.skip_samples[slots[k]][0] : 0;
      int after = 0;
      int invalid_dumps = 0;
      lmk_track_bench::dumps_of(observed, slots[k], dumps);
      foreach (dumps[i]) begin
        int gap;
        real time_gap;
        bit invalid = dumps[i].flags[DUMP_F_INVALID];
        bit first_after_skip = skips > 0 && dumps[i].sample_time > 48'(skip_sample) &&
                               (i == 0 || dumps[i-1].sample_time <= 48'(skip_sample));
        if (dumps[i].sample_time <= 48'(stuck_sample)) continue;
        after++;
        invalid_dumps += invalid;
        if (invalid != first_after_skip)
          bench.fail($sformatf("slot %0d dump %0d at sample %0d: invalid %0d, skip on block of sample %0d",
                               slots[k], i, dumps[i].sample_time, invalid, skip_sample));
        if (i == 0) continue;
        gap = int'(dumps[i].aux - dumps[i-1].aux);
        time_gap = real'(dumps[i].sample_time - dumps[i-1].sample_time);
        if (invalid ? (gap <= int'(lengths[k]) || gap > 2 * int'(lengths[k]) + 1) : gap != int'(lengths[k]))
          bench.fail($sformatf("slot %0d dump %0d: epoch %0d after %0d (invalid %0d)", slots[k], i,
                               dumps[i].aux, dumps[i-1].aux, invalid));
        if (time_gap < gap * per_epoch - d || time_gap > gap * per_epoch + d)
          bench.fail($sformatf("slot %0d dump %0d: %0.0f input samples for %0d epochs, expected %0.1f",
                               slots[k], i, time_gap, gap, gap * per_epoch));
      end
      if (skips > 1) bench.fail($sformatf("slot %0d skipped %0d times", slots[k], skips));
      if (after < 2 || invalid_dumps != (skips > 0)) begin
        bench.fail($sformatf("slot %0d: %0d dumps after the event, %0d of them invalid", slots[k],
                             after, invalid_dumps));
        foreach (observed[i]) if (observed[i].slot == slots[k]) $display("%s:   %s", name, observed[i].describe());
        for (int i = 0; i < bench.model.expect_slot[slots[k]].size(); i++)
          $display("%s:   model %s", name, bench.model.expect_slot[slots[k]][i].describe());
        $display("%s:   stuck at sample %0d, skip at %p, model state %0d epoch %0d last raised %0d dump_cnt %0d started %0d next_block %0d",
                 name, stuck_sample, bench.model.skip_samples[slots[k]], bench.model.slots[slots[k]].state,
                 bench.model.slots[slots[k]].epoch, bench.model.slots[slots[k]].last_raised,
                 bench.model.slots[slots[k]].dump_cnt, bench.model.slots[slots[k]].started,
                 bench.model.slots[slots[k]].next_block);
      end
      $display("%s: slot %0d %s, %0d dumps after the event, %0d skips, %0d invalid dumps", name,
               slots[k], arms[k].band == BAND_GPS ? "GPS" : "GLONASS", after, skips, invalid_dumps);
    end
    if (bench.model.skips == 0) bench.fail("no running slot skipped a block");
    foreach (slots[k]) begin
      if (arms[k].band == BAND_GLO && bench.model.skip_samples[slots[k]].size() == 0)
        bench.fail($sformatf("GLONASS slot %0d did not skip", slots[k]));
    end
  endtask

  static function void check_overrun_state(lmk_track_bench bench, string where, int unsigned expected,
                                           bit [31:0] count, bit [31:0] status, bit [31:0] lines,
                                           bit line);
    bit flagged = expected > 0;
    if (count != expected)
      bench.fail($sformatf("%s: RING_OVERRUNS %0d, model %0d", where, count, expected));
    if (status[lmk_reg_pkg::IRQ_OVERRUN_LSB] != flagged)
      bench.fail($sformatf("%s: IRQ_STATUS %h, model %0d overruns", where, status, expected));
    if (lines[3] != flagged || line != flagged)
      bench.fail($sformatf("%s: IRQ_LINES %h, irq line %b, model %0d overruns", where, lines, line,
                           expected));
  endfunction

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

  // PENDING EPOCH SEEN BY THE HOST
  // The code phase crosses into epoch E on the last sample of block B, so E is raised on the
  // first sample of block B + 1. The CODE and CTRL words are read between the two blocks and
  // compared with the per-sample rule, and the dump of the next block must carry E once.
  static task track_pending_read(lmk_env env, string name);
    localparam int unsigned BLOCKS = 330;  // the run's first epoch falls inside block B
    localparam int unsigned SLOT = 40;     // phase 3, so the window spans a round boundary
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_rec dumps[$];
    lmk_track_arm_t arm;
    lmk_ctx_pkg::ctx_code_t code;
    lmk_ctx_pkg::ctx_ctrl_t ctrl;
    bit [63:0] word;
    longint glo_start;
    longint block;
    longint position_end;
    longint chips_end;
    bit [31:0] epoch_end;
    int unsigned ms_end;
    longint unsigned round_b;
    longint unsigned round_next;
    longint unsigned read_first;
    longint unsigned read_last;
    longint unsigned epoch_sample;
    int unsigned raised;

    void'(bench.add_glo(3, 123.4, 1500.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    // Two epochs on, so that the first epoch of the run falls inside the run
    arm = bench.from_truth(0, 2, glo_start, 1);
    arm.epoch += 2;
    lmk_track_bench::place_epoch(arm, BLOCKS * BLOCK_LEN);
    bench.arm_slot(SLOT, arm);
    block = glo_start + BLOCKS - 1;

    // Expected words after block B: the code phase has advanced over 64 BLOCKS samples, the last
    // of which crossed into epoch_end, and the last epoch raised is the one before it
    position_end = lmk_track_bench::position(GLO_CODE_LEN, arm.epoch, arm.chip, arm.frac)
                 + longint'(arm.code_rate) * BLOCKS * BLOCK_LEN;
    chips_end = position_end >>> 32;
    epoch_end = 32'(chips_end / GLO_CODE_LEN);
    if (chips_end % GLO_CODE_LEN != 0
        || position_end - longint'(arm.code_rate) >= (chips_end <<< 32)
        || epoch_end != arm.epoch + 2)
      bench.fail("set-up: the crossing is not on the last sample of block B");
    ms_end = (arm.ms_in_bit + int'(epoch_end - 1 - arm.epoch)) % 20;

    // Read between the write-back of block B and the load of block B + 1
    round_b = bench.model.predict_round(block);
    while (env.cycle() < round_b + ROUND_CYCLES + 32) begin
      longint unsigned left = round_b + ROUND_CYCLES + 32 - env.cycle();
      env.wait_cycles(left > 2000 ? 2000 : int'(left));
      round_b = bench.model.predict_round(block);
    end
    round_next = bench.model.predict_round(block + 1);
    read_first = env.cycle();
    env.host.read_word(SLOT, 3, word);
    code = word;
    env.host.read_word(SLOT, 4, word);
    ctrl = word;
    read_last = env.cycle();
    if (read_first < round_b + 3 * PHASE_CYCLES + LOAD_CYCLE + PHASE_CYCLES
        || read_last >= round_next + 2 * PHASE_CYCLES + LOAD_CYCLE)
      bench.fail($sformatf("reads on cycles %0d to %0d leave the window from round %0d to %0d",
                           read_first, read_last, round_b, round_next));
    $display("%s: block %0d, words read on cycles %0d to %0d: epoch %0d frac %h chip %0d behind %0d ms %0d",
             name, block, read_first, read_last, code.epoch, code.frac, ctrl.chip, ctrl.behind,
             ctrl.ms_in_bit);
    if (code.epoch != epoch_end || code.frac != position_end[31:0])
      bench.fail($sformatf("CODE reads epoch %0d frac %h, expected epoch %0d frac %h", code.epoch,
                           code.frac, epoch_end, position_end[31:0]));
    if (ctrl.chip != 0 || ctrl.behind || ctrl.next_block != 16'(block + 1))
      bench.fail($sformatf("CTRL reads chip %0d behind %0d next block %0d, expected 0, 0, %0d",
                           ctrl.chip, ctrl.behind, ctrl.next_block, 16'(block + 1)));
    if (ctrl.ms_in_bit != 5'(ms_end) || !ctrl.started || ctrl.dump_cnt != 5'(arm.int_len))
      bench.fail($sformatf("CTRL reads ms_in_bit %0d started %0d dump_cnt %0d, expected %0d, 1, %0d",
                           ctrl.ms_in_bit, ctrl.started, ctrl.dump_cnt, ms_end, arm.int_len));

    while (env.fe.strobes < (block + 1) * 128 + 3 * 40_000) env.wait_cycles(2000);
    bench.finish(observed);

    // Epoch E raised once, on the first sample of block B + 1, and the next epoch after it
    epoch_sample = 2 * BLOCK_LEN * longint'(block + 1);
    lmk_track_bench::dumps_of(observed, SLOT, dumps);
    raised = 0;
    foreach (dumps[d]) begin
      if (dumps[d].aux == 16'(epoch_end)) begin
        raised++;
        if (dumps[d].sample_time != 48'(epoch_sample))
          bench.fail($sformatf("dump of epoch %0d at input sample %0d, expected %0d", epoch_end,
                               dumps[d].sample_time, epoch_sample));
        if (d + 1 < dumps.size() && dumps[d+1].aux != 16'(epoch_end + 1))
          bench.fail($sformatf("dump after epoch %0d carries epoch %0d", epoch_end, dumps[d+1].aux));
      end
    end
    if (raised != 1) bench.fail($sformatf("%0d dumps carry epoch %0d, expected 1", raised, epoch_end));
    if (dumps.size() < 2) bench.fail($sformatf("%0d dumps, expected at least 2", dumps.size()));
  endtask

  // BIT-SYNC READS BESIDE DUMPS IN FLIGHT
  // Every slot searches noise for a bit edge under limits that are never met, so its best and
  // second counts move on about every other dump. The twelve slots of a phase share one epoch
  // timing and bring their dumps as one burst, and each slot of a phase runs its own generation,
  // so no two of them read alike in word 0. The host reads bit-sync words back to back around the
  // bursts, mostly of slots that dump in them, and now and then reads past slot 47 or writes a
  // word. A read returns the state after every dump transferred before its request is accepted.
  // The test places a transfer only within its phase, so a read of a slot that dumps in that
  // window may return the state before or after that dump, and nothing else.
  static task track_bsync_reads(lmk_env env, string name);
    localparam int unsigned RUN_MS = 12;
    localparam longint unsigned EARLY = 20;  // a dump is transferred no earlier than this before its phase ends
    localparam longint unsigned LATE = 48;   // and no later than this after
    localparam longint unsigned ACCEPT = 3;  // from the AR handshake to the earliest acceptance by the unit
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_bsync_snap_t snaps[NUM_SLOT][$];
    bit [31:0] first_word[NUM_SLOT][4];
    lmk_bsync_read_t reads[$];
    int unsigned extra[NUM_SLOT];
    int unsigned lead_in[NUM_PHASE] = '{1000, 2000, 4000, 14000};  // samples to the first epoch, by phase
    int unsigned proven[NUM_SLOT];
    longint unsigned quiet;
    longint far_glo;
    longint far_gps;
    longint glo_start;
    longint gps_start;
    longint unsigned end_sample;
    int unsigned jumps = 0;
    int unsigned beyond_reads = 0;
    int unsigned refused_writes = 0;
    int unsigned exact = 0;
    int unsigned window = 0;
    int unsigned differ = 0;
    int unsigned delayed = 0;
    int unsigned delayed_window = 0;
    int unsigned moving = 0;
    bit stop = 0;
    bit [31:0] value;
    bit [1:0] resp;

    env.max_cycles = 1_500_000;
    bench.setup();
    env.host.write_bsync(1'b0, 20, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF, 5'd0);
    bench.model.bsync.cfg.auto_align = 0;
    bench.model.bsync.cfg.int_len = 20;
    bench.model.bsync.cfg.profile = 0;
    bench.model.bsync.cfg.gps_threshold = 65535;
    bench.model.bsync.cfg.gps_margin = 65535;
    bench.model.bsync.cfg.glo_threshold = 65535;
    bench.model.bsync.cfg.glo_margin = 65535;
    bench.model.bsync.cfg.mark_errors = 0;

    fork
      // MODEL STATE AFTER EACH DUMP
      // The model takes a phase's dumps at the phase's load, before they reach the dump bus.
      begin
        int unsigned seen[NUM_SLOT];
        foreach (seen[s]) begin
          seen[s] = bench.model.expect_slot[s].size();
          for (int w = 0; w < 4; w++) first_word[s][w] = bench.model.bsync.word(s, w);
        end
        while (!stop) begin
          env.wait_cycles(1);
          foreach (seen[s]) begin
            int unsigned count = bench.model.expect_slot[s].size();
            if (count == seen[s]) continue;
            if (count != seen[s] + 1) jumps++;
            for (int k = seen[s]; k < count; k++) begin
              lmk_bsync_snap_t snap;
              snap.done = bench.model.expect_slot[s][k].cycle;
              for (int w = 0; w < 4; w++) snap.word[w] = bench.model.bsync.word(s, w);
              snaps[s].push_back(snap);
            end
            seen[s] = count;
          end
        end
      end

      begin
        // QUIET LATENCY
        // Nothing is armed, so every read is accepted at the earliest
        for (int k = 0; k < 16; k++) begin
          int unsigned s = $urandom_range(NUM_SLOT - 1);
          int unsigned w = $urandom_range(3);
          longint unsigned latency;
          env.axil.read(env.host.slot_addr(s, 32'h70 + 4 * w), value, resp);
          latency = env.axil.last_r_cycle - env.axil.last_ar_cycle;
          if (resp != RESP_OKAY || value != bench.model.bsync.word(s, w))
            bench.fail($sformatf("idle slot %0d bit-sync word %0d reads %h resp %0d, model %h", s, w, value, resp,
                                 bench.model.bsync.word(s, w)));
          if (k == 0) quiet = latency;
          else if (latency != quiet)
            bench.fail($sformatf("bit-sync read of an idle unit answered after %0d cycles, before after %0d",
                                 latency, quiet));
        end

        // GENERATIONS
        // Slot s is armed 1 + extra[s] times, all but the last time for a far block and disabled
        // again before it starts.
        far_glo = bench.block_ahead(BAND_GLO, 3000);
        far_gps = bench.block_ahead(BAND_GPS, 1500);
        foreach (extra[s]) extra[s] = (s % NUM_ENGINE + 3 * (s / NUM_ENGINE)) % 15;
        for (int pass = 0; pass < 15; pass++) begin
          bit any = 0;
          for (int s = 0; s < NUM_SLOT; s++) begin
            if (extra[s] <= pass) continue;
            any = 1;
            if (pass == 0) begin
              bench.arm_slot(s, noise_arm(s, ((s / NUM_ENGINE) % 2 == 1) ? far_glo : far_gps, 100));
            end else begin
              bit predicted;
              env.host.arm(s, resp);
              predicted = bench.model.arm(s, env.axil.last_b_cycle);
              if (!predicted || resp != RESP_OKAY)
                bench.fail($sformatf("slot %0d arm %0d answered %0d, model %0d", s, pass + 1, resp, predicted));
              if (predicted && resp != RESP_OKAY) bench.model.cancel_arm(s);
            end
            env.host.disable_slot(s, resp);
            bench.model.disable_slot(s, env.axil.last_b_cycle);
            if (resp != RESP_OKAY) bench.fail($sformatf("slot %0d disable answered %0d", s, resp));
          end
          if (any) env.wait_cycles(2 * ROUND_CYCLES + 64);
        end

        // RUN
        // GPS block k and GLONASS block 2k start on the same input sample
        glo_start = bench.block_ahead(BAND_GLO, 240);
        if (glo_start % 2 != 0) glo_start++;
        gps_start = glo_start / 2;
        if (gps_start < bench.block_ahead(BAND_GPS, 60)) bench.fail("set-up: the GPS start block is too close");
        for (int s = 0; s < NUM_SLOT; s++)
          bench.arm_slot(s, noise_arm(s, ((s / NUM_ENGINE) % 2 == 1) ? glo_start : gps_start,
                                      lead_in[s / NUM_ENGINE]));
        if (env.fe.strobes >= glo_start * 128) bench.fail("set-up: the arms ended after the start block");

        // READS
        end_sample = glo_start * 128 + (RUN_MS + 1) * 40_000;
        while (env.fe.strobes < end_sample) begin
          longint unsigned now = env.cycle();
          int due[$];
          int unsigned s;
          int unsigned w;
          int pick;
          foreach (snaps[k]) if (snaps[k].size() > 0 && snaps[k][$].done + LATE >= now) due.push_back(k);
          pick = $urandom_range(99);
          if (due.size() == 0) begin
            // Poll in short steps, so that no burst passes between two idle reads
            env.wait_cycles(8);
            if ($urandom_range(99) != 0) continue;
            s = $urandom_range(NUM_SLOT - 1);
          end else begin
            longint unsigned burst = snaps[due[0]][$].done;
            foreach (due[k]) if (snaps[due[k]][$].done < burst) burst = snaps[due[k]][$].done;
            // The model shows a phase's dumps about 116 cycles before the phase ends. Wait until
            // shortly before they can reach the unit, then read back to back through the burst.
            if (now + EARLY + 24 < burst) begin
              env.wait_cycles(int'(burst - EARLY - 24 - now) + $urandom_range(0, 24));
              continue;
            end
            s = (pick < 70) ? due[$urandom_range(due.size() - 1)] : $urandom_range(NUM_SLOT - 1);
            env.wait_cycles($urandom_range(0, 2));
          end
          w = ($urandom_range(9) < 4) ? 0 : ($urandom_range(9) < 8) ? 1 : $urandom_range(2, 3);
          if (pick >= 92) begin
            env.axil.write(env.host.slot_addr(s, 32'h70 + 4 * w), $urandom, resp);
            refused_writes++;
            if (resp != RESP_SLVERR)
              bench.fail($sformatf("write of slot %0d bit-sync word %0d answered %0d", s, w, resp));
          end else if (pick >= 84) begin
            int unsigned beyond = NUM_SLOT + $urandom_range(15);
            bit [15:0] addr = 16'(32'(R_SLOT_BASE) + 32'(R_SLOT_STRIDE) * beyond + 32'h70 + 4 * w);
            env.axil.read(addr, value, resp);
            beyond_reads++;
            if (resp != RESP_SLVERR)
              bench.fail($sformatf("read of slot %0d bit-sync word %0d at %h answered %0d", beyond, w, addr, resp));
          end else begin
            lmk_bsync_read_t entry;
            env.axil.read(env.host.slot_addr(s, 32'h70 + 4 * w), value, resp);
            entry.slot = s;
            entry.word = w;
            entry.ar_cycle = env.axil.last_ar_cycle;
            entry.r_cycle = env.axil.last_r_cycle;
            entry.value = value;
            entry.resp = resp;
            reads.push_back(entry);
          end
        end
        stop = 1;
      end
    join

    bench.finish(observed);
    if (jumps > 0) bench.fail($sformatf("the model took two dumps of one slot between two cycles %0d times", jumps));
    for (int s = 0; s < NUM_SLOT; s++)
      if (bench.count_dumps(observed, s) < RUN_MS) bench.fail($sformatf("slot %0d wrote %0d dumps", s,
                                                                       bench.count_dumps(observed, s)));

    // READS AGAINST THE MODEL
    // A later read of a slot must not return a state older than one an earlier read has shown.
    foreach (reads[i]) begin
      lmk_bsync_read_t entry = reads[i];
      longint unsigned latency = entry.r_cycle - entry.ar_cycle;
      longint unsigned accepted = entry.ar_cycle + ACCEPT + latency - quiet;
      int unsigned low = 0;
      int unsigned high = 0;
      int unsigned earliest = 0;
      int unsigned latest = 0;
      bit matched = 0;
      bit changes = 0;
      bit [31:0] before_value;
      string candidates = "";
      if (latency < quiet)
        bench.fail($sformatf("slot %0d bit-sync word %0d answered %0d cycles after AR, faster than an idle unit",
                             entry.slot, entry.word, latency));
      for (int k = 0; k < snaps[entry.slot].size(); k++) begin
        if (snaps[entry.slot][k].done + LATE < accepted) low++;
        if (snaps[entry.slot][k].done < accepted + EARLY) high++;
      end
      for (int unsigned n = low; n <= high; n++) begin
        bit [31:0] expected = (n == 0) ? first_word[entry.slot][entry.word] : snaps[entry.slot][n-1].word[entry.word];
        if (n > low && expected != before_value) changes = 1;
        before_value = expected;
        candidates = {candidates, $sformatf(" %h (after dump %0d)", expected, n)};
        if (entry.value == expected) begin
          if (!matched) earliest = n;
          latest = n;
          matched = 1;
        end
      end
      if (low == high) exact++;
      else window++;
      if (changes) differ++;
      if (latency > quiet) delayed++;
      if (latency > quiet && low != high) delayed_window++;
      if (entry.word == 1 && entry.value != 0) moving++;
      if (entry.resp != RESP_OKAY)
        bench.fail($sformatf("slot %0d bit-sync word %0d read at cycle %0d answered %0d", entry.slot, entry.word,
                             entry.ar_cycle, entry.resp));
      else if (!matched)
        bench.fail($sformatf("slot %0d bit-sync word %0d accepted in cycle %0d (AR %0d, %0d cycles) reads %h, model%s",
                             entry.slot, entry.word, accepted, entry.ar_cycle, latency, entry.value, candidates));
      else if (latest < proven[entry.slot])
        bench.fail($sformatf("slot %0d bit-sync word %0d accepted in cycle %0d reads %h, the state before dump %0d, which an earlier read showed",
                             entry.slot, entry.word, accepted, entry.value, proven[entry.slot]));
      else if (earliest > proven[entry.slot]) proven[entry.slot] = earliest;
    end
    $display("%s: %0d reads, %0d exact, %0d beside a dump of their slot (%0d of them where the dump changes the word), %0d held by the unit (%0d beside a dump of their slot), %0d best counts above 0",
             name, reads.size(), exact, window, differ, delayed, delayed_window, moving);
    $display("%s: %0d reads past slot 47 and %0d writes refused, quiet latency %0d cycles", name, beyond_reads,
             refused_writes, quiet);

    // COVERAGE OF THE RUN
    if (reads.size() < 300 || window < 60 || differ < 15 || delayed < 40 || delayed_window < 15 || moving < 50 ||
        beyond_reads < 10 || refused_writes < 10)
      bench.fail("the run did not reach the reads it is meant to make");
  endtask

  // A slot on noise alone. Slots of phases 0 and 2 are GPS, of phases 1 and 3 GLONASS, and the
  // first epoch of every slot of a phase falls on the same sample.
  static function lmk_track_arm_t noise_arm(int unsigned slot, longint start_block, int unsigned lead);
    lmk_track_arm_t arm;
    bit glonass = (slot / NUM_ENGINE) % 2 == 1;
    int unsigned d = glonass ? 2 : 4;
    real chip_rate = glonass ? 0.511e6 : 1.023e6;
    arm.band = glonass ? BAND_GLO : BAND_GPS;
    arm.prn = glonass ? 0 : 1 + slot % 32;
    arm.fdma = glonass ? int'(slot % 14) - 7 : 0;
    arm.antenna = slot % 4;
    arm.start_block = start_block;
    arm.carr = {32'(slot), 32'h0};
    arm.carr_rate = 32'(longint'($floor((350.0 * slot - 8000.0) * d / 40.0e6 * 4294967296.0 + 0.5)));
    arm.code_rate = 32'(longint'($floor(chip_rate * d / 40.0e6 * 4294967296.0 + 0.5)));
    arm.epoch = 32'(7000 + 37 * slot);
    arm.chip = 0;
    arm.frac = 0;
    arm.int_len = 1;
    arm.spacing = 4;
    arm.partial = 0;
    arm.wipe = 0;
    arm.profile = 0;
    lmk_track_bench::place_epoch(arm, longint'(lead));
    arm.ms_in_bit = (7 * slot) % 20;
    return arm;
  endfunction

endclass
