class lmk_acq_bench extends lmk_track_bench;

  lmk_model_clone        clone_model;
  lmk_model_snap         snap_model;
  lmk_model_search       search_model;
  lmk_acq_host           acq;
  lmk_roll_gen           roll;
  lmk_model_rec          expect_acq[$];

  // LAST CAPTURE
  int unsigned           snap_antenna;
  band_e                 snap_band;
  int                    snap_fdma;
  int unsigned           snap_length;
  bit                    snap_half;
  longint                snap_first_block;
  longint unsigned       snap_b_cycle;

  // Cycles of the last search, from the start write to the interrupt
  longint unsigned       search_cycles;

  function new(lmk_env env, string name, bit with_roll = 1'b0);
    super.new(env, name);
    clone_model = new();
    model = clone_model;
    listener.model = clone_model;
    snap_model = new();
    search_model = new();
    acq = new(env.host);
    if (with_roll) begin
      roll = new(env.tb);
      env.gen = roll;
      env.fe.source = roll;
    end
  endfunction

  // Cycle at the given offset into a round, at least margin cycles from now
  task wait_round_offset(int unsigned offset, int unsigned margin = 16);
    longint unsigned issue = next_round_cycle(offset, margin);
    if (env.cycle() < issue) env.wait_cycles(int'(issue - env.cycle()));
  endtask

  // ARM WITH THE OWNER BITS
  // The roll generator gives its own truth at each antenna.
  function lmk_track_arm_t truth(int s, int unsigned antenna, longint start_block, int unsigned int_len,
                                 int unsigned partial = 0);
    lmk_track_arm_t arm = from_truth(s, antenna, start_block, int_len, partial);
    if (roll != null) begin
      lmk_sat sat = roll.sats[s];
      int unsigned d = sat.glonass ? 2 : 4;
      longint unsigned m0 = longint'(start_block) * BLOCK_LEN * d;
      real chips = roll.roll_code_chips(s, antenna, m0);
      real cycles = roll.roll_carrier_cycles(s, antenna, m0);
      real fcw = sat.glonass ? real'(glo_fcw) : real'($signed(gps_fcw));
      real mixed = cycles - (real'(m0) * fcw) / 4294967296.0;
      real epochs = $floor(chips / sat.code_len());
      real in_code = chips - epochs * sat.code_len();
      arm.carr[63:32] = 32'(longint'($floor(mixed - $floor(mixed / 4294967296.0) * 4294967296.0)));
      arm.carr[31:0] = 32'(longint'($floor((mixed - $floor(mixed)) * 4294967296.0)));
      arm.epoch = 32'(longint'(epochs));
      arm.chip = int'($floor(in_code));
      arm.frac = 32'(longint'($floor((in_code - $floor(in_code)) * 4294967296.0)));
      arm.ms_in_bit = int'(longint'(epochs) % 20);
    end
    return arm;
  endfunction

  task arm_owned(int unsigned slot, lmk_track_arm_t arm, bit rate_hw);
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
    if (!predicted) fail($sformatf("slot %0d: the model refuses the arm for block %0d", slot, arm.start_block));
    if ((resp == RESP_OKAY) != predicted)
      fail($sformatf("slot %0d arm answered %0d, model %0d", slot, resp, predicted));
  endtask

  // Loop profile p from the specification's table: 0 pull-in at 1 ms
  task pull_in_profile(int unsigned p, int unsigned threshold = 0, int unsigned loss_time = 0);
    bit [15:0] base = lmk_reg_pkg::LOOP_PROFILE_BASE + 16'(p) * lmk_reg_pkg::LOOP_PROFILE_STRIDE;
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_CTRL, 32'h0A);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_PLL_K1, 32'd762921);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_PLL_K2, 32'd942405);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_PLL_K3, 32'd0);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_FLL_K1, 32'd64949878);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_FLL_K2, 32'd0);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_DLL_K1, 32'd879609);
    env.host.write(base + lmk_reg_pkg::ADDR_LOOP_LOCK, {16'(loss_time), 16'(threshold)});
    model.loop.profile[p] = '{ctrl: 32'h0A, pll_k: '{762921, 942405, 0}, fll_k: '{64949878, 0},
                              dll_k: 879609, lock_threshold: 16'(threshold), loss_time: 16'(loss_time)};
  endtask

  task loop_lock(int unsigned slot, output bit [31:0] value);
    env.host.read(env.host.slot_addr(slot, 32'(lmk_reg_pkg::ADDR_SLOT_LOOP)), value);
  endtask

  // SNAPSHOT
  // Starts a capture in the middle of a round, away from the block that the buses change on
  task capture(int unsigned antenna, band_e band, int fdma, int unsigned length, bit half,
               output bit [1:0] resp);
    acq.snap_setup(antenna, band, fdma, length, half);
    wait_round_offset(128);
    acq.snap_start(resp, snap_b_cycle);
    if (resp != RESP_OKAY) return;
    snap_antenna = antenna;
    snap_band = band;
    snap_fdma = fdma;
    snap_length = length;
    snap_half = half;
    snap_first_block = lmk_model_snap::first_block_of(model, band, snap_b_cycle);
  endtask

  // Waits for done and checks the start sample and phase against the model
  task finish_capture(output bit ok, input bit rejected_expected = 1'b0);
    bit busy;
    bit done;
    bit rejected;
    longint unsigned start;
    bit [31:0] phase;
    longint unsigned band_samples = lmk_model_snap::band_samples_needed(snap_band, snap_half, snap_length);
    longint unsigned limit = env.cycle() + 2 * band_samples * lmk_model_snap::decimation(snap_band) + 5000;
    ok = 0;
    do begin
      env.wait_cycles(500);
      acq.snap_status(busy, done, rejected);
    end while (!done && env.cycle() < limit);
    if (!done || busy) begin
      fail($sformatf("capture of %0d samples started on cycle %0d not done by cycle %0d", snap_length,
                     snap_b_cycle, env.cycle()));
      return;
    end
    if (rejected && !rejected_expected) fail("capture ended with rejected set, so blocks were lost");
    snap_model.capture(model.dfe[snap_antenna], snap_antenna, snap_band, snap_fdma, snap_length, snap_half,
                       snap_first_block);
    acq.snap_start_sample(start, phase);
    if (start != snap_model.start_sample || phase != snap_model.phase)
      fail($sformatf("capture from block %0d: start sample %0d phase %0d, model %0d and %0d",
                     snap_first_block, start, phase, snap_model.start_sample, snap_model.phase));
    $display("%s: capture of %0d samples of antenna %0d band %0d channel %0d from block %0d, start sample %0d",
             name, snap_length, snap_antenna, snap_band, snap_fdma, snap_first_block, start);
    ok = 1;
  endtask

  // SEARCH
  function lmk_model_search_cfg_t window(int unsigned prn, int unsigned lag_first, int unsigned lag_count,
                                         int bin_first, int unsigned bin_count, bit [31:0] spacing,
                                         int unsigned coherent, int unsigned noncoherent);
    lmk_model_search_cfg_t s;
    s.band = snap_band;
    s.prn = prn;
    s.lag_first = lag_first;
    s.lag_count = lag_count;
    s.bin_first = 16'(bin_first);
    s.bin_count = bin_count;
    s.bin_spacing = spacing;
    s.coherent = coherent;
    s.noncoherent = noncoherent;
    return s;
  endfunction

  // Runs one search and checks the results, the words read and the ACQ record. The cycles are
  // counted from the start write to the rise of interrupt line 1, with only SEARCH enabled.
  task search(lmk_model_search_cfg_t s, output lmk_acq_result_t result);
    bit [1:0] resp;
    longint unsigned b_cycle;
    longint unsigned issue;
    longint unsigned irq_cycle = 0;
    longint unsigned limit;
    bit [31:0] status;
    int unsigned wrong = 0;

    acq.acq_setup(s.prn, s.band, s.lag_first, s.lag_count, int'($signed(s.bin_first)), s.bin_count,
                  s.bin_spacing, s.coherent, s.noncoherent);
    env.host.write(R_IRQ_STATUS, 32'hFFFF_FFFF);
    env.host.write(R_IRQ_ENABLE, 32'h1 << lmk_reg_pkg::IRQ_SEARCH_LSB);
    search_model.run(snap_model, s);
    lmk_snap_reads::clear();
    limit = longint'(search_model.passes) * search_model.pass_samples + 400_000;

    issue = env.cycle();
    fork
      begin
        while (env.tb.irq[IRQ_SEARCH_TIME] !== 1'b1 && env.cycle() - issue < limit) @(posedge env.tb.clk);
        if (env.tb.irq[IRQ_SEARCH_TIME] === 1'b1) irq_cycle = env.cycle();
      end
      acq.acq_start(resp, b_cycle);
    join
    search_cycles = irq_cycle - issue;
    if (resp != RESP_OKAY) fail($sformatf("ACQ_CTRL start answered %0d", resp));
    if (irq_cycle == 0) begin
      fail($sformatf("no search interrupt within %0d cycles of the start", limit));
      return;
    end
    $display("%s: search of %0d passes of %0d samples, %0d cycles from the start write to the interrupt",
             name, search_model.passes, search_model.pass_samples, search_cycles);

    acq.acq_result(result);
    $display("%s: peaks %0d at %0d/%0d, %0d at %0d/%0d, %0d at %0d/%0d, %0d at %0d/%0d (power at lag/bin), mean cell %0d",
             name, result.peak[0].power, result.peak[0].lag, result.peak[0].bin, result.peak[1].power,
             result.peak[1].lag, result.peak[1].bin, result.peak[2].power, result.peak[2].lag, result.peak[2].bin,
             result.peak[3].power, result.peak[3].lag, result.peak[3].bin,
             result.noise_count > 0 ? 16 * longint'(result.noise_sum) / result.noise_count : 0);
    if (result.busy || !result.done || result.rejected)
      fail($sformatf("ACQ_STATUS busy %0d done %0d rejected %0d after the interrupt", result.busy,
                     result.done, result.rejected));
    for (int e = 0; e < 4; e++)
      if (result.peak[e].power != search_model.peak[e].power || result.peak[e].lag != search_model.peak[e].lag ||
          result.peak[e].bin != int'($signed(search_model.peak[e].bin[7:0])))
        fail($sformatf("peak %0d: power %0d lag %0d bin %0d, model power %0d lag %0d bin %0d", e,
                       result.peak[e].power, result.peak[e].lag, result.peak[e].bin,
                       search_model.peak[e].power, search_model.peak[e].lag,
                       $signed(search_model.peak[e].bin)));
    if (result.noise_sum != search_model.noise_sum || result.noise_count != search_model.noise_count)
      fail($sformatf("noise floor %0d over %0d cells, model %0d over %0d", result.noise_sum,
                     result.noise_count, search_model.noise_sum, search_model.noise_count));

    // Snapshot words, sample by sample, as the search read them
    if (lmk_snap_reads::words.size() < (search_model.pass_samples + 15) / 16)
      fail($sformatf("the search read %0d snapshot words, a pass needs %0d", lmk_snap_reads::words.size(),
                     (search_model.pass_samples + 15) / 16));
    foreach (lmk_snap_reads::words[a]) begin
      bit [63:0] seen = lmk_snap_reads::words[a];
      bit [63:0] want = snap_model.memory[a];
      if (!snap_model.known[a]) continue;
      for (int k = 0; k < 16; k++) begin
        if (seen[4 * k +: 4] != want[4 * k +: 4]) begin
          wrong++;
          if (wrong <= 8)
            fail($sformatf("snapshot sample %0d (I code %0d, Q code %0d) reads I %0d Q %0d; sums I %0d Q %0d",
                           16 * a + k, want[4 * k +: 2], want[4 * k + 2 +: 2], seen[4 * k +: 2],
                           seen[4 * k + 2 +: 2], (16 * a + k < snap_model.sum_i.size()) ? snap_model.sum_i[16 * a + k] : 0,
                           (16 * a + k < snap_model.sum_q.size()) ? snap_model.sum_q[16 * a + k] : 0));
        end
      end
    end
    if (wrong > 0) fail($sformatf("%0d snapshot samples differ from the model", wrong));

    expect_acq.push_back(search_model.record(s.band, s.prn, snap_fdma, snap_model.start_sample));
    env.host.read(R_IRQ_STATUS, status);
    env.host.write(R_IRQ_ENABLE, 32'h0);
    env.host.write(R_IRQ_STATUS, 32'h1 << lmk_reg_pkg::IRQ_SEARCH_LSB);
  endtask

  // Half-chip lag and bin of the truth for satellite s at the last capture
  function void true_cell(int s, real bin_hz, output int lag, output int bin);
    lmk_sat sat = env.gen.sats[s];
    real t0 = real'(snap_model.start_sample) / lmk_model_snap::decimation(snap_band)
              - real'(snap_model.phase) / real'(snap_model.inc);
    longint unsigned m = longint'(t0 * lmk_model_snap::decimation(snap_band));
    real chips = (roll != null) ? roll.roll_code_chips(s, snap_antenna, m) : env.gen.code_chips(s, snap_antenna, m);
    real in_code = chips - $floor(chips / sat.code_len()) * sat.code_len();
    lag = int'($floor(2.0 * in_code + 0.5)) % (2 * sat.code_len());
    bin = int'($floor(sat.doppler_at(real'(m) / 40.0e6) / bin_hz + 0.5));
  endfunction

  // CLONE
  function lmk_model_clone_req_t clone_request(int unsigned source, int unsigned target, int unsigned antenna,
                                               int code_offset, int carr_offset, int freq_offset,
                                               int unsigned int_len, int unsigned profile);
    lmk_model_clone_req_t req;
    req.source = source;
    req.target = target;
    req.antenna = antenna;
    req.code_offset = 32'(code_offset);
    req.carr_offset = 32'(carr_offset);
    req.freq_offset = 32'(freq_offset);
    req.int_len = int_len;
    req.profile = profile;
    req.cycle = 0;
    return req;
  endfunction

  // Offsets of antenna b against antenna a for satellite s at input sample m, in the units of the
  // clone registers, from the generator's geometry
  function void geometry_offsets(int s, int unsigned a, int unsigned b, longint unsigned m,
                                 output int code_offset, output int carr_offset, output int freq_offset);
    lmk_sat sat = env.gen.sats[s];
    int unsigned d = sat.glonass ? 2 : 4;
    real code_a = (roll != null) ? roll.roll_code_chips(s, a, m) : env.gen.code_chips(s, a, m);
    real code_b = (roll != null) ? roll.roll_code_chips(s, b, m) : env.gen.code_chips(s, b, m);
    real carr_a = (roll != null) ? roll.roll_carrier_cycles(s, a, m) : env.gen.carrier_cycles(s, a, m);
    real carr_b = (roll != null) ? roll.roll_carrier_cycles(s, b, m) : env.gen.carrier_cycles(s, b, m);
    real carr_a2 = (roll != null) ? roll.roll_carrier_cycles(s, a, m + 40_000) : env.gen.carrier_cycles(s, a, m + 40_000);
    real carr_b2 = (roll != null) ? roll.roll_carrier_cycles(s, b, m + 40_000) : env.gen.carrier_cycles(s, b, m + 40_000);
    real phase = carr_b - carr_a;
    real rate = ((carr_b2 - carr_a2) - (carr_b - carr_a)) / 40_000.0 * d;
    code_offset = int'($floor((code_b - code_a) * 65536.0 + 0.5));
    carr_offset = int'(longint'($floor((phase - $floor(phase)) * 4294967296.0 + 0.5)));
    freq_offset = int'($floor(rate * 4294967296.0 + 0.5));
  endfunction

  task clone(lmk_model_clone_req_t req, output lmk_model_clone_e predicted, output bit [1:0] resp);
    longint unsigned b_cycle;
    acq.clone_setup(req.source, req.target, req.antenna, req.code_offset, req.carr_offset, req.freq_offset,
                    req.int_len, req.profile);
    acq.clone_start(resp, b_cycle);
    req.cycle = b_cycle;
    predicted = clone_model.start_clone(req);
    if (resp != RESP_OKAY) fail($sformatf("CLONE_CTRL start answered %0d", resp));
  endtask

  // Polls CLONE_STATUS until busy clears and compares the outcome with the model
  task finish_clone(output bit [3:0] status);
    bit [3:0] want;
    longint unsigned limit = env.cycle() + 40 * ROUND_CYCLES;
    do begin
      env.wait_cycles(32);
      acq.clone_status(status);
    end while (status[0] && env.cycle() < limit);
    model.advance(env.cycle());
    case (clone_model.outcome)
      CLONE_DONE: want = 4'b0010;
      CLONE_ABORTED: want = 4'b0100;
      CLONE_REJECTED: want = 4'b1000;
      default: want = 4'b0001;
    endcase
    if (clone_model.ambiguous)
      fail("the clone start fell inside the source's write-back window, so the test cannot tell the capture");
    if (status != want)
      fail($sformatf("CLONE_STATUS %04b, model expects %04b (outcome %s)", status, want,
                     clone_model.outcome.name()));
    if (clone_model.outcome == CLONE_DONE)
      $display("%s: clone of slot %0d onto slot %0d captured the state after block %0d%s, %0d write-backs postponed for a crossing and %0d for a pending epoch",
               name, clone_model.request.source, clone_model.request.target, clone_model.capture_block,
               clone_model.capture_repeated ? " from the store of a repeated bus block" : "",
               clone_model.deferred_crossing, clone_model.deferred_pending);
  endtask

  // LOOP STATE OF THE CLONE
  // The loops copy the source's integrators on the clone event, which comes between the start and
  // the end seen by finish_clone, after every dump of the source already served. The model takes
  // the event here, so a source dump whose service overlaps that span would leave the order open.
  task clone_loops();
    longint unsigned start_cycle = clone_model.request.cycle;
    int unsigned source = clone_model.request.source;
    int unsigned target = clone_model.request.target;
    model.advance(env.cycle());
    foreach (model.loop.trace[t]) begin
      lmk_loop_trace_t entry = model.loop.trace[t];
      if (entry.slot != source) continue;
      if (entry.written + 8 >= start_cycle && entry.cycle <= env.cycle() + 8)
        fail($sformatf("source dump of epoch %0d served from cycle %0d to %0d, across the clone from cycle %0d to %0d, so the event's order is open",
                       entry.epoch, entry.cycle, entry.written, start_cycle, env.cycle()));
    end
    foreach (model.loop.trace[t])
      if (model.loop.trace[t].slot == target && model.loop.trace[t].cycle > start_cycle)
        fail($sformatf("target slot %0d dumped on cycle %0d before the clone ended", target,
                       model.loop.trace[t].cycle));
    model.clone_event(source, target, clone_model.slots[target].generation, clone_model.request.freq_offset);
    $display("%s: clone event for slot %0d from slot %0d, generation %0d, F %0d A %0d stage %s", name, target,
             source, clone_model.slots[target].generation, model.loop.state[target].f, model.loop.state[target].a,
             model.loop.state[target].stage.name());
  endtask

  // Target words as the clone wrote them, read while the target is still armed
  task check_target_words(int unsigned target);
    bit [63:0] value;
    bit [31:0] status;
    int unsigned wrong = 0;
    for (int w = 0; w < lmk_ctx_pkg::CTX_WORDS; w++) begin
      env.host.read_word(target, w, value);
      if (value != clone_model.slots[target].word[w]) begin
        wrong++;
        fail($sformatf("target slot %0d word %0d is %h, model %h", target, w, value,
                       clone_model.slots[target].word[w]));
      end
    end
    env.host.read(env.host.slot_addr(target, 32'(R_SLOT_STATUS)), status);
    if (status[1:0] != SLOT_ARMED)
      fail($sformatf("target slot %0d is in state %0d after its words were read, so the words may show its run",
                     target, status[1:0]));
    if (status[5:2] != clone_model.slots[target].generation)
      fail($sformatf("target slot %0d generation %0d, model %0d", target, status[5:2],
                     clone_model.slots[target].generation));
  endtask

  task check_irq_bit(int unsigned bit_index, string label);
    bit [31:0] status;
    env.host.read(R_IRQ_STATUS, status);
    if (!status[bit_index]) fail($sformatf("IRQ_STATUS %h: %s bit %0d not set", status, label, bit_index));
    env.host.write(R_IRQ_STATUS, 32'h1 << bit_index);
  endtask

  // Source and target dumps of one epoch must be close in time, so the target's epoch count
  // continues the source's without a jump
  function void check_epochs(lmk_model_rec observed[$], int unsigned source, int unsigned target,
                             int unsigned band_length);
    lmk_model_rec src[$];
    lmk_model_rec dst[$];
    int unsigned matched = 0;
    dumps_of(observed, source, src);
    dumps_of(observed, target, dst);
    if (dst.size() == 0) begin
      fail($sformatf("target slot %0d wrote no dump", target));
      return;
    end
    for (int i = 1; i < dst.size(); i++)
      if (16'(dst[i].aux - dst[i-1].aux) == 0 || 16'(dst[i].aux - dst[i-1].aux) > 20)
        fail($sformatf("target dumps %0d and %0d carry epochs %0d and %0d", i - 1, i, dst[i-1].aux, dst[i].aux));
    foreach (dst[i]) begin
      foreach (src[j]) begin
        if (src[j].aux == dst[i].aux) begin
          longint gap = longint'(dst[i].sample_time) - longint'(src[j].sample_time);
          matched++;
          if (gap > 400 || gap < -400)
            fail($sformatf("epoch %0d: target dump at input sample %0d, source at %0d", dst[i].aux,
                           dst[i].sample_time, src[j].sample_time));
        end
      end
    end
    if (matched == 0) fail("no target dump shares its epoch count with a source dump");
  endfunction

  // RECORDS
  // Every record is compared: the ACQ records with the searches in order, the rest with the
  // tracking and clone model
  task finish_acq(output lmk_model_rec observed[$]);
    lmk_model_rec acq_seen[$];
    lmk_model_rec rest[$];
    longint unsigned settle;
    string field;
    string want;
    string got;
    env.wait_cycles(3000);
    drain();
    settle = env.cycle() - 2000;
    model.advance(env.cycle());
    observed.delete();
    foreach (drained[r]) begin
      lmk_model_rec rec = convert(drained[r]);
      observed.push_back(rec);
      if (rec.kind == REC_ACQ) acq_seen.push_back(rec);
      else rest.push_back(rec);
    end
    foreach (observed[o])
      if (o > 0 && observed[o].seq != observed[o-1].seq + 1)
        fail($sformatf("sequence gap at ring record %0d: %0d after %0d", o, observed[o].seq, observed[o-1].seq));
    if (acq_seen.size() != expect_acq.size())
      fail($sformatf("%0d ACQ records, %0d searches done", acq_seen.size(), expect_acq.size()));
    foreach (acq_seen[i]) begin
      if (i >= expect_acq.size()) break;
      field = expect_acq[i].differ(acq_seen[i], want, got);
      if (field != "") fail($sformatf("ACQ record %0d field %s expected %s observed %s", i, field, want, got));
    end
    sb.allow_late_errors = model.late_total > 0;
    sb.check(model, rest, settle, 1'b1);
    foreach (sb.messages[m]) fail(sb.messages[m]);
    $display("%s: %0d records compared, %0d ACQ records", name, sb.compared + acq_seen.size(), acq_seen.size());
  endtask

endclass

class lmk_acq_tests;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "acq_snap_gps":          acq_snap_gps(env, name);
      "acq_snap_glo_edge":     acq_snap_glo_edge(env, name);
      "acq_search_short":      acq_search(env, name, 1'b0);
      "acq_search_full":       acq_search(env, name, 1'b1);
      "acq_collide":           acq_collide(env, name);
      "acq_clone_mid":         acq_clone_mid(env, name);
      "acq_clone_cross":       acq_clone_epoch(env, name, 0);
      "acq_clone_pending":     acq_clone_epoch(env, name, 1);
      "acq_clone_negative":    acq_clone_epoch(env, name, 2);
      "acq_clone_busy":        acq_clone_busy(env, name);
      "acq_clone_disabled":    acq_clone_disabled(env, name);
      "acq_clone_repeat":      acq_clone_repeat(env, name);
      "acq_clone_lock_short":  acq_clone_lock(env, name, 1'b0);
      "acq_clone_lock_full":   acq_clone_lock(env, name, 1'b1);
      "acq_handover_short":    acq_handover(env, name, 1'b0);
      "acq_handover_full":     acq_handover(env, name, 1'b1);
      default: found = 1'b0;
    endcase
  endtask

  // GPS CAPTURES
  // A full-rate capture is read back through a search that covers every sample. A half-rate
  // capture is checked by its start sample and phase, and a search of it is rejected.
  static task acq_snap_gps(lmk_env env, string name);
    lmk_acq_bench bench = new(env, name);
    lmk_acq_result_t result;
    lmk_model_rec observed[$];
    bit [1:0] resp;
    bit ok;
    int lag;
    int bin;
    bit [31:0] spacing = 32'(longint'(500.0 / 2.046e6 * 4294967296.0));

    void'(bench.add_gps(14, 345.6, 1250.0));
    env.gen.sats[0].azimuth = 3.1415926;      // facing antenna 2
    bench.setup();
    env.host.write(R_IRQ_STATUS, 32'hFFFF_FFFF);
    bench.capture(2, BAND_GPS, 0, 2 * 2046, 1'b0, resp);
    if (resp != RESP_OKAY) bench.fail($sformatf("SNAP_CTRL start answered %0d", resp));
    bench.finish_capture(ok);
    bench.check_irq_bit(lmk_reg_pkg::IRQ_SNAP_LSB, "SNAP");
    if (ok) begin
      bench.true_cell(0, 500.0, lag, bin);
      bench.search(bench.window(14, lag / 128, 1, bin - 1, 3, spacing, 1, 2), result);
      if (result.peak[0].lag != lag && result.peak[0].lag != (lag + 1) % 2046 &&
          result.peak[0].lag != (lag + 2045) % 2046)
        bench.fail($sformatf("strongest cell at lag %0d, truth %0d", result.peak[0].lag, lag));
    end

    // Half rate, odd length
    bench.capture(1, BAND_GPS, 0, 1001, 1'b1, resp);
    bench.finish_capture(ok);
    bench.acq.acq_setup(14, BAND_GPS, 0, 1, 0, 1, 0, 1, 1);
    begin
      longint unsigned b_cycle;
      bench.acq.acq_start(resp, b_cycle);
      env.wait_cycles(20);
      bench.acq.acq_result(result);
      if (!result.rejected) bench.fail("a search of a 1.022 Msps GPS capture was not rejected");
    end
    bench.finish_acq(observed);
  endtask

  // GLONASS CAPTURES AT THE BAND EDGES
  // Channels -7 and 6 carry the largest mixer offsets, and -7 a negative carrier.
  static task acq_snap_glo_edge(lmk_env env, string name);
    lmk_acq_bench bench = new(env, name);
    lmk_acq_result_t result;
    lmk_model_rec observed[$];
    bit [1:0] resp;
    bit ok;
    int lag;
    int bin;
    int channels[2] = '{-7, 6};
    bit [31:0] spacing = 32'(longint'(500.0 / 1.022e6 * 4294967296.0));

    void'(bench.add_glo(-7, 123.4, -3300.0));
    void'(bench.add_glo(6, 321.0, 2100.0));
    env.gen.sats[0].azimuth = 4.712389;       // facing antenna 3
    env.gen.sats[1].azimuth = 0.0;            // facing antenna 0
    bench.setup();
    foreach (channels[c]) begin
      bench.capture(c == 0 ? 3 : 0, BAND_GLO, channels[c], 2 * 1022, 1'b1, resp);
      if (resp != RESP_OKAY) bench.fail($sformatf("SNAP_CTRL start answered %0d", resp));
      bench.finish_capture(ok);
      if (!ok) continue;
      bench.true_cell(c, 500.0, lag, bin);
      bench.search(bench.window(0, lag / 128, 1, bin - 1, 3, spacing, 1, 2), result);
      if (result.peak[0].lag != lag && result.peak[0].lag != (lag + 1) % 1022 &&
          result.peak[0].lag != (lag + 1021) % 1022)
        bench.fail($sformatf("channel %0d: strongest cell at lag %0d, truth %0d", channels[c],
                             result.peak[0].lag, lag));
    end
    bench.finish_acq(observed);
  endtask

  // SEARCH FOR A GENERATED SATELLITE
  // The short run searches the group that holds the true lag over five bins. The full run is the
  // window of the requirements: 16 groups by 41 bins over 4 ms, timed from the start write to the
  // interrupt against 5.5 million cycles.
  static task acq_search(lmk_env env, string name, bit full);
    lmk_acq_bench bench = new(env, name);
    lmk_acq_result_t result;
    lmk_model_rec observed[$];
    bit [1:0] resp;
    bit ok;
    int lag;
    int bin;
    bit [31:0] spacing = 32'(longint'(500.0 / 2.046e6 * 4294967296.0));
    int unsigned prn = 7 + $urandom_range(0, 20);
    real doppler = real'($urandom_range(0, 16000)) - 8000.0;
    real code = real'($urandom_range(0, 1022)) + 0.37;

    if (full) env.max_cycles = 9_000_000;
    void'(bench.add_gps(prn, code, doppler));
    void'(bench.add_gps(prn + 3, 500.0 - code * 0.3, -doppler * 0.5));
    env.gen.sats[0].cn0 = 47.0;
    env.gen.sats[0].azimuth = 0.0;
    bench.setup();
    bench.capture(0, BAND_GPS, 0, 4 * 2046, 1'b0, resp);
    if (resp != RESP_OKAY) bench.fail($sformatf("SNAP_CTRL start answered %0d", resp));
    bench.finish_capture(ok);
    if (!ok) return;
    bench.true_cell(0, 500.0, lag, bin);
    $display("%s: PRN %0d at lag %0d (half chips) and bin %0d (%0.1f Hz)", name, prn, lag, bin, doppler);
    if (full) bench.search(bench.window(prn, 0, 16, -20, 41, spacing, 1, 4), result);
    else bench.search(bench.window(prn, lag / 128, 1, bin - 2, 5, spacing, 1, 4), result);
    if (((int'(result.peak[0].lag) - lag + 2047) % 2046) > 2 || result.peak[0].bin < bin - 1 ||
        result.peak[0].bin > bin + 1)
      bench.fail($sformatf("strongest cell lag %0d bin %0d, truth lag %0d bin %0d", result.peak[0].lag,
                           result.peak[0].bin, lag, bin));
    if (full) begin
      $display("FIGURE search_cycles %0d (limit 5500000)", bench.search_cycles);
      if (bench.search_cycles > 5_500_000)
        bench.fail($sformatf("the search took %0d cycles, more than 5.5 million", bench.search_cycles));
    end
    bench.finish_acq(observed);
  endtask

  // CAPTURE AND SEARCH REQUESTS THAT MEET
  // Each unit rejects a start while the other runs, and the running one carries on unharmed.
  static task acq_collide(lmk_env env, string name);
    lmk_acq_bench bench = new(env, name);
    lmk_acq_result_t result;
    lmk_model_rec observed[$];
    bit [1:0] resp;
    bit ok;
    bit busy;
    bit done;
    bit rejected;
    longint unsigned b_cycle;
    bit [31:0] spacing = 32'(longint'(500.0 / 2.046e6 * 4294967296.0));

    void'(bench.add_gps(3, 700.0, 900.0));
    env.gen.sats[0].azimuth = 0.0;
    bench.setup();

    // First capture, so a search has a snapshot to run on
    bench.capture(0, BAND_GPS, 0, 2046 * 2, 1'b0, resp);
    bench.finish_capture(ok);

    // Search start during a capture
    bench.acq.acq_setup(3, BAND_GPS, 0, 1, 0, 1, spacing, 1, 1);
    bench.capture(0, BAND_GPS, 0, 2046 * 2, 1'b0, resp);
    env.wait_cycles(2000);
    bench.acq.acq_start(resp, b_cycle);
    bench.acq.acq_result(result);
    if (resp != RESP_OKAY || !result.rejected || result.busy)
      bench.fail($sformatf("search start during a capture: answered %0d, ACQ_STATUS rejected %0d busy %0d",
                           resp, result.rejected, result.busy));
    bench.acq.snap_status(busy, done, rejected);
    if (!busy || rejected) bench.fail("the capture stopped or was marked rejected by a search start");

    // A second capture start during the capture
    bench.acq.snap_start(resp, b_cycle);
    bench.acq.snap_status(busy, done, rejected);
    if (!rejected || !busy) bench.fail($sformatf("capture start during a capture: rejected %0d busy %0d", rejected, busy));
    bench.finish_capture(ok, 1'b1);

    // Capture start during a search, which must go on to the model's result
    fork
      bench.search(bench.window(3, 0, 2, -3, 7, spacing, 1, 2), result);
      begin
        env.wait_cycles(3000);
        bench.acq.snap_start(resp, b_cycle);
        bench.acq.snap_status(busy, done, rejected);
        if (!rejected || busy) bench.fail($sformatf("capture start during a search: rejected %0d busy %0d",
                                                    rejected, busy));
        bench.acq.acq_result(result);
        if (!result.busy) bench.fail("the search stopped at a capture start");
      end
    join
    bench.finish_acq(observed);
  endtask

  // CLONE WHILE THE SOURCE IS MID-INTEGRATION
  // The source runs 4 ms integrations with a partial, and the clone is taken inside one. Both slots are scoreboarded, the target's words are read back, and a host arm of the
  // reserved target is refused.
  static task acq_clone_mid(lmk_env env, string name);
    lmk_acq_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_clone_e predicted;
    lmk_track_arm_t arm;
    bit [1:0] resp;
    bit [3:0] status;
    int code_offset;
    int carr_offset;
    int freq_offset;
    longint start;

    void'(bench.add_glo(2, 210.5, 1700.0));
    bench.setup();
    start = bench.block_ahead(BAND_GLO, 12);
    arm = bench.truth(0, 0, start, 4, 2);
    bench.arm_slot(3, arm);
    while (env.fe.strobes < start * 128 + 3 * 40_000 + 20_000) env.wait_cycles(2000);

    bench.geometry_offsets(0, 0, 1, env.fe.strobes, code_offset, carr_offset, freq_offset);
    bench.wait_round_offset(100);
    bench.clone(bench.clone_request(3, 29, 1, code_offset, carr_offset, freq_offset, 1, 0), predicted, resp);
    if (predicted != CLONE_WAITING) bench.fail($sformatf("model outcome %s at the start", predicted.name()));
    env.host.arm(29, resp);
    if (resp != RESP_SLVERR) bench.fail($sformatf("host arm of the reserved target answered %0d", resp));
    bench.finish_clone(status);
    if (status[1]) bench.check_target_words(29);
    bench.check_irq_bit(lmk_reg_pkg::IRQ_CLONE_LSB, "CLONE");
    if (bench.clone_model.slots[3].started == 0) bench.fail("the source was not integrating at the capture");
    while (env.fe.strobes < start * 128 + 6 * 40_000) env.wait_cycles(2000);
    bench.finish_acq(observed);
    bench.check_epochs(observed, 3, 29, GLO_CODE_LEN);
    begin
      lmk_model_rec dumps[$];
      int unsigned after = 0;
      lmk_track_bench::dumps_of(observed, 3, dumps);
      foreach (dumps[i]) if (longint'(dumps[i].sample_time) > bench.clone_model.capture_block * 128) after++;
      if (after == 0) bench.fail("the source wrote no dump after the capture, so the integration across it is unchecked");
    end
  endtask

  // CLONES AT AN EPOCH
  // The first epoch of the source is placed so that the write-back after the start is postponed:
  //   0 the one-block advance reaches the epoch (epoch on sample 20 of a block)
  //   1 the write-back holds the pending epoch (epoch on sample 0 of a block)
  //   2 as 0 with a slowed source code rate, so that the next write-back leaves less than a
  //     chip and a code offset of minus one chip borrows from the epoch count
  static task acq_clone_epoch(lmk_env env, string name, int kind);
    lmk_acq_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_clone_e predicted;
    lmk_track_arm_t arm;
    bit [1:0] resp;
    bit [3:0] status;
    longint start;
    longint unsigned round_start;
    int unsigned k = 24;
    int unsigned sample = (kind == 1) ? 64 * k : 64 * k + 20;
    int code_offset = (kind == 2) ? -65536 : 1234;

    void'(bench.add_glo(-3, 77.7, -900.0));
    bench.setup();
    start = bench.block_ahead(BAND_GLO, 12);
    arm = bench.truth(0, 2, start, 2);
    if (kind == 2) arm.code_rate = 32'h0200_0000;
    lmk_track_bench::place_epoch(arm, sample);
    bench.arm_slot(8, arm);

    // The start falls after the write-back of block start + k - 2 and before the next one
    round_start = bench.model.predict_round(start + k - 2);
    while (env.cycle() < round_start + 100) env.wait_cycles(1);
    bench.clone(bench.clone_request(8, 40, 3, code_offset, 32'h4000_0000, -512, 1, 0), predicted, resp);
    bench.finish_clone(status);
    if (status[1]) bench.check_target_words(40);
    if (bench.clone_model.capture_block != start + k)
      bench.fail($sformatf("model captured block %0d, the test placed the capture at block %0d",
                           bench.clone_model.capture_block, start + k));
    case (kind)
      0: if (bench.clone_model.deferred_crossing != 1 || bench.clone_model.deferred_pending != 0)
           bench.fail("the model did not postpone the capture for a crossing");
      1: if (bench.clone_model.deferred_pending != 1)
           bench.fail("the model did not postpone the capture for a pending epoch");
      default: if (!bench.clone_model.target_behind)
           bench.fail("the model's target did not borrow from the epoch count");
    endcase
    while (env.fe.strobes < start * 128 + 5 * 40_000) env.wait_cycles(2000);
    bench.finish_acq(observed);
    if (bench.count_dumps(observed, 40) == 0) bench.fail("target slot 40 wrote no dump");
  endtask

  // CLONE ONTO A BUSY TARGET, AND REQUESTS THAT ARE REFUSED
  static task acq_clone_busy(lmk_env env, string name);
    lmk_acq_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_clone_e predicted;
    lmk_track_arm_t arm;
    bit [1:0] resp;
    bit [3:0] status;
    bit [63:0] original[lmk_ctx_pkg::CTX_WORDS];
    bit [63:0] after;
    longint start;

    void'(bench.add_gps(11, 600.0, -2000.0));
    bench.setup();
    start = bench.block_ahead(BAND_GPS, 6);
    bench.arm_slot(13, bench.truth(0, 0, start, 1));
    bench.arm_slot(14, bench.truth(0, 1, start + 400, 1));    // armed far ahead
    bench.arm_slot(15, bench.truth(0, 2, start, 1));
    while (env.fe.strobes < start * 256 + 2 * 40_000) env.wait_cycles(2000);

    for (int t = 0; t < 7; t++) begin
      lmk_model_clone_req_t req;
      int unsigned target;
      case (t)
        0: req = bench.clone_request(13, 14, 3, 0, 0, 0, 1, 0);       // target armed
        1: req = bench.clone_request(13, 15, 3, 0, 0, 0, 1, 0);       // target running
        2: req = bench.clone_request(13, 13, 3, 0, 0, 0, 1, 0);       // same slot
        3: req = bench.clone_request(13, 20, 3, 0, 0, 0, 0, 0);       // no integration length
        4: req = bench.clone_request(13, 20, 3, 65537, 0, 0, 1, 0);   // offset past a chip
        5: req = bench.clone_request(13, 50, 3, 0, 0, 0, 1, 0);       // no such target
        default: req = bench.clone_request(21, 20, 3, 0, 0, 0, 1, 0); // idle source
      endcase
      target = req.target < NUM_SLOT ? req.target : 20;
      foreach (original[w]) env.host.read_word(target, w, original[w]);
      bench.clone(req, predicted, resp);
      if (predicted != (t == 6 ? CLONE_ABORTED : CLONE_REJECTED))
        bench.fail($sformatf("case %0d: model outcome %s", t, predicted.name()));
      bench.finish_clone(status);
      bench.check_irq_bit(lmk_reg_pkg::IRQ_CLONE_LSB, "CLONE");
      foreach (original[w]) begin
        env.host.read_word(target, w, after);
        // The engine moves the state words of a running slot
        if (after != original[w] && !(bench.model.slots[target].state == SLOT_RUNNING && w >= 1 && w <= 4))
          bench.fail($sformatf("case %0d: slot %0d word %0d changed from %h to %h", t, target, w, original[w], after));
      end
    end
    while (env.fe.strobes < start * 256 + 4 * 40_000) env.wait_cycles(2000);
    bench.finish_acq(observed);
  endtask

  // SOURCE DISABLED BEFORE THE CAPTURE
  // The source sits in phase 2, the clone starts just after its write-back and the disable
  // takes effect at its next load, ahead of the next write-back.
  static task acq_clone_disabled(lmk_env env, string name);
    lmk_acq_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_clone_e predicted;
    bit [1:0] resp;
    bit [3:0] status;
    bit [63:0] value;
    longint start;

    void'(bench.add_glo(0, 400.0, 300.0));
    bench.setup();
    start = bench.block_ahead(BAND_GLO, 12);
    bench.arm_slot(26, bench.truth(0, 1, start, 5));
    while (env.fe.strobes < start * 128 + 3 * 40_000) env.wait_cycles(2000);

    bench.wait_round_offset(2 * PHASE_CYCLES + PHASE_CYCLES + LOAD_CYCLE + 8);
    bench.clone(bench.clone_request(26, 33, 2, 0, 0, 0, 1, 0), predicted, resp);
    env.host.disable_slot(26, resp);
    bench.model.disable_slot(26, env.axil.last_b_cycle);
    bench.finish_clone(status);
    if (bench.clone_model.outcome != CLONE_ABORTED) bench.fail("the model did not abort the clone");
    bench.check_irq_bit(lmk_reg_pkg::IRQ_CLONE_LSB, "CLONE");
    env.host.read_word(33, 0, value);
    if (value != 0) bench.fail($sformatf("target PARAM %h written by an aborted clone", value));
    env.wait_cycles(20_000);
    bench.finish_acq(observed);
  endtask

  // CLONE FROM THE STORE OF A REPEATED GPS BLOCK
  // The GPS bus repeats its block in every second round. The clone starts after the source's
  // write-back in a round that processed a new block, so the next store of the source is that of
  // the repeated block, with the words as loaded, and the target starts one block after them.
  static task acq_clone_repeat(lmk_env env, string name);
    lmk_acq_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_model_clone_e predicted;
    bit [1:0] resp;
    bit [3:0] status;
    int code_offset;
    int carr_offset;
    int freq_offset;
    longint start;
    longint processed = -1;

    void'(bench.add_gps(7, 310.5, 1250.0));
    bench.setup();
    start = bench.block_ahead(BAND_GPS, 6);
    bench.arm_slot(5, bench.truth(0, 0, start, 2));
    while (env.fe.strobes < start * 256 + 3 * 40_000) env.wait_cycles(2000);

    // Round in which the source's phase processed a new GPS block
    bench.geometry_offsets(0, 0, 2, env.fe.strobes, code_offset, carr_offset, freq_offset);
    for (int tries = 0; tries < 4 && processed < 0; tries++) begin
      longint unsigned round_start;
      bench.wait_round_offset(PHASE_CYCLES + LOAD_CYCLE + 24);
      bench.model.advance(env.cycle());
      round_start = bench.model.round_of(env.cycle());
      if (bench.model.newest(BAND_GPS, round_start) != bench.model.newest(BAND_GPS, bench.model.round_of(round_start - 1)))
        processed = bench.model.newest(BAND_GPS, round_start);
    end
    if (processed < 0) begin
      bench.fail("no round with a new GPS block was found");
      return;
    end
    bench.clone(bench.clone_request(5, 30, 2, code_offset, carr_offset, freq_offset, 1, 0), predicted, resp);
    if (predicted != CLONE_WAITING) bench.fail($sformatf("model outcome %s at the start", predicted.name()));
    bench.finish_clone(status);
    if (status[1]) bench.check_target_words(30);
    bench.check_irq_bit(lmk_reg_pkg::IRQ_CLONE_LSB, "CLONE");
    if (!bench.clone_model.capture_repeated || bench.clone_model.capture_block != processed)
      bench.fail($sformatf("model captured the state after block %0d (repeated %0d), the test placed the capture on the repeat of block %0d",
                           bench.clone_model.capture_block, bench.clone_model.capture_repeated, processed));
    while (env.fe.strobes < start * 256 + 10 * 40_000) env.wait_cycles(2000);
    bench.finish_acq(observed);
    bench.check_epochs(observed, 5, 30, GPS_CODE_LEN);
    if (bench.count_dumps(observed, 30) < 4)
      bench.fail($sformatf("target slot 30 wrote %0d dumps", bench.count_dumps(observed, 30)));
  endtask

  // CLONE ONTO THE NEIGHBORING ANTENNA DURING ROLL
  // Four antennas around the 3 m body at 4 rpm. The source is tracked by the hardware loops from
  // 30 Hz off, and the clone carries offsets from the geometry. Every record
  // of both slots is compared with the model, which takes the loops' copy of the integrators. The
  // target must reach phase lock within 20 ms of its start, and its epoch count must continue the
  // source's. The short run clones after the source's first four tracking dumps and checks the
  // target's first five dumps, from the third of which on the integration runs on the rates that
  // the copied integrators gave.
  static task acq_clone_lock(lmk_env env, string name, bit full);
    lmk_acq_bench bench = new(env, name, 1'b1);
    lmk_model_rec observed[$];
    lmk_model_clone_e predicted;
    lmk_track_arm_t arm;
    bit [1:0] resp;
    bit [3:0] status;
    bit [31:0] lock;
    int code_offset;
    int carr_offset;
    int freq_offset;
    longint start;
    longint unsigned target_start;
    longint unsigned locked_at = 0;

    if (full) env.max_cycles = 6_000_000;
    void'(bench.add_gps(19, 812.25, 2400.0));
    env.gen.sats[0].cn0 = 45.0;
    env.gen.sats[0].azimuth = 0.6;            // nearer antenna 0 than antenna 1
    bench.setup();
    bench.pull_in_profile(0);
    start = bench.block_ahead(BAND_GPS, 6);
    arm = bench.truth(0, 0, start, 1);

    // The source starts 30 Hz off, so its frequency integrator still moves by hertz per dump at
    // the clone, and a target that started from its dump's rate instead of the copied integrator
    // would commit other rates
    arm.carr_rate += 32'(longint'($floor(30.0 * 4.0 / 40.0e6 * 4294967296.0 + 0.5)));
    bench.arm_owned(4, arm, 1'b1);
    while (env.fe.strobes < start * 256 + (full ? 20 : 6) * 40_000) env.wait_cycles(2000);

    bench.geometry_offsets(0, 0, 1, env.fe.strobes + 2000, code_offset, carr_offset, freq_offset);
    bench.wait_round_offset(100);
    bench.clone(bench.clone_request(4, 17, 1, code_offset, carr_offset, freq_offset, 1, 0), predicted, resp);
    bench.finish_clone(status);
    if (!status[1]) begin
      bench.fail("the clone did not end done");
      return;
    end
    bench.clone_loops();
    begin
      bit [63:0] value;
      lmk_ctx_pkg::ctx_param_t param;
      env.host.read_word(17, 0, value);
      param = value;
      target_start = longint'(lmk_model_slot::unwrap_block(param.start_block,
                                                          bench.model.newest(BAND_GPS, env.cycle()))) * 256;
    end
    $display("%s: offsets code %0d carrier %0d frequency %0d, target starts at input sample %0d", name,
             code_offset, carr_offset, freq_offset, target_start);

    while (env.fe.strobes < target_start + (full ? 24 : 6) * 40_000) begin
      env.wait_cycles(8000);
      bench.loop_lock(17, lock);
      if (lock[0] && locked_at == 0 && env.fe.strobes > target_start) locked_at = env.fe.strobes;
    end
    if (full) begin
      real ms = locked_at > 0 ? real'(locked_at - target_start) / 40_000.0 : -1.0;
      $display("FIGURE clone_lock_ms %0.2f (limit 20)", ms);
      if (locked_at == 0 || ms > 20.0)
        bench.fail($sformatf("target phase lock %0.2f ms after its start, limit 20 ms", ms));
    end
    bench.finish_acq(observed);
    if (bench.model.loop.state[17].gen != bench.clone_model.slots[17].generation ||
        bench.model.loop.state[17].stage != LOOP_TRACK)
      bench.fail($sformatf("target slot 17 is in loop stage %s with generation %0d, so no dump of the clone was compared",
                           bench.model.loop.state[17].stage.name(), bench.model.loop.state[17].gen));
    bench.check_epochs(observed, 4, 17, GPS_CODE_LEN);
    if (bench.count_dumps(observed, 17) < 4)
      bench.fail($sformatf("target slot 17 wrote %0d dumps, too few to show the copied integrators",
                           bench.count_dumps(observed, 17)));
  endtask

  // ACQUISITION TO TRACKING HANDOVER
  // A satellite found in a snapshot is armed from the search result, the snapshot's start sample
  // and phase, by the handover rule, and tracked by the hardware loops. The full run searches the
  // whole window over 4 ms and requires phase lock. The short run searches the true group over
  // 2 ms. Both check that the armed slot correlates, against a control slot far off the code.
  static task acq_handover(lmk_env env, string name, bit full);
    lmk_acq_bench bench = new(env, name);
    lmk_acq_result_t result;
    lmk_track_arm_t arm;
    bit [1:0] resp;
    bit ok;
    int lag;
    int bin;
    bit [31:0] spacing = 32'(longint'(500.0 / 2.046e6 * 4294967296.0));
    int unsigned prn = 24;
    real bin_hz = 500.0;
    real t0;
    real d;
    real x;
    longint signed_rate;
    longint start;
    longint unsigned locked_at = 0;
    bit [31:0] lock;
    lmk_model_rec observed[$];

    if (full) env.max_cycles = 12_000_000;
    void'(bench.add_gps(prn, 455.8, -3721.0));
    env.gen.sats[0].cn0 = 46.0;
    env.gen.sats[0].azimuth = 0.0;
    bench.setup();
    bench.pull_in_profile(0);
    bench.capture(0, BAND_GPS, 0, (full ? 4 : 2) * 2046, 1'b0, resp);
    bench.finish_capture(ok);
    if (!ok) return;
    bench.true_cell(0, bin_hz, lag, bin);
    if (full) bench.search(bench.window(prn, 0, 16, -20, 41, spacing, 1, 4), result);
    else bench.search(bench.window(prn, lag / 128, 1, bin - 2, 5, spacing, 1, 2), result);

    // Handover rule
    start = bench.block_ahead(BAND_GPS, 6);
    arm = bench.from_truth(0, 0, start, 1);
    t0 = real'(bench.snap_model.start_sample) / 4.0 - real'(bench.snap_model.phase) / real'(bench.snap_model.inc);
    signed_rate = longint'($signed(32'(longint'(result.peak[0].bin) * longint'(spacing))));
    d = real'(signed_rate) * real'(bench.snap_model.inc) / 18446744073709551616.0;
    arm.carr_rate = 32'(longint'($floor(real'(signed_rate) * real'(bench.snap_model.inc) / 4294967296.0 + 0.5)));
    arm.code_rate = 32'(longint'($floor(4294967296.0 * 1.023e6 * (1.0 + d * 10.0e6 / 1575.42e6) / 10.0e6 + 0.5)));
    x = real'(result.peak[0].lag) / 2.0 + (64.0 * start - t0) * real'(arm.code_rate) / 4294967296.0;
    x = x - $floor(x / 1023.0) * 1023.0;
    arm.chip = int'($floor(x));
    arm.frac = 32'(longint'($floor((x - $floor(x)) * 4294967296.0)));
    arm.carr = 0;
    arm.epoch = 0;
    arm.ms_in_bit = 0;
    $display("%s: found lag %0d bin %0d (truth %0d and %0d), armed at chip %0.3f", name, result.peak[0].lag,
             result.peak[0].bin, lag, bin, x);
    bench.arm_owned(9, arm, 1'b1);

    // A control slot 500 chips away sees noise only
    arm.chip = (arm.chip + 500) % GPS_CODE_LEN;
    bench.arm_owned(10, arm, 1'b0);

    while (env.fe.strobes < start * 256 + (full ? 30 : 6) * 40_000) begin
      env.wait_cycles(8000);
      bench.loop_lock(9, lock);
      if (lock[0] && locked_at == 0) locked_at = env.fe.strobes;
    end
    if (full) begin
      $display("FIGURE handover_lock_ms %0.2f", locked_at > 0 ? real'(locked_at - start * 256) / 40_000.0 : -1.0);
      if (locked_at == 0) bench.fail("the handed-over slot never reached phase lock");
    end

    // The search must have found the truth, and the slot must correlate: its prompt power stands
    // well above that of the control slot
    if (((int'(result.peak[0].lag) - lag + 2047) % 2046) > 2 || result.peak[0].bin < bin - 1 ||
        result.peak[0].bin > bin + 1)
      bench.fail($sformatf("strongest cell lag %0d bin %0d, truth lag %0d bin %0d", result.peak[0].lag,
                           result.peak[0].bin, lag, bin));
    bench.drain();
    foreach (bench.drained[r]) observed.push_back(lmk_track_bench::convert(bench.drained[r]));
    begin
      real power[2] = '{0.0, 0.0};
      int unsigned count[2] = '{0, 0};
      for (int c = 0; c < 2; c++) begin
        lmk_model_rec dumps[$];
        lmk_track_bench::dumps_of(observed, 9 + c, dumps);
        foreach (dumps[i]) begin
          if (i < 1) continue;
          power[c] += real'($signed(dumps[i].word[2])) ** 2 + real'($signed(dumps[i].word[3])) ** 2;
          count[c]++;
        end
      end
      if (count[0] < 3 || count[1] < 3)
        bench.fail($sformatf("%0d dumps of the handed-over slot and %0d of the control", count[0], count[1]));
      else begin
        real ratio = (power[0] / count[0]) / (power[1] / count[1] + 1.0);
        $display("%s: prompt power of the handed-over slot %0.1f times that of the control", name, ratio);
        if (ratio < 5.0) bench.fail($sformatf("prompt power only %0.2f times that of the control slot", ratio));
      end
    end
  endtask

endclass
