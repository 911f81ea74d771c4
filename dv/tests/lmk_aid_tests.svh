// Hands every beat taken on the aiding port to the model
class lmk_aid_hook extends lmk_aid_listener;
  lmk_model_aid aid;

  function new(lmk_model_aid aid);
    this.aid = aid;
  endfunction

  virtual function void taken(bit [63:0] data, bit last, longint unsigned cycle);
    aid.beat(data, last, cycle);
  endfunction
endclass

// Aiding source, registers and model beside a tracking bench
class lmk_aid_agent;

  // REGISTERS OF THE AIDING SECTION
  localparam bit [15:0]   ADDR_CTRL = lmk_reg_pkg::ADDR_AID_CTRL;
  localparam bit [15:0]   ADDR_STATUS = lmk_reg_pkg::ADDR_AID_STATUS;
  localparam bit [15:0]   ADDR_TAKEN = lmk_reg_pkg::ADDR_AID_TAKEN;
  localparam bit [15:0]   ADDR_DROP_A = lmk_reg_pkg::ADDR_AID_DROP_A;
  localparam bit [15:0]   ADDR_DROP_B = lmk_reg_pkg::ADDR_AID_DROP_B;
  localparam bit [15:0]   ADDR_DROP_C = lmk_reg_pkg::ADDR_AID_DROP_C;
  localparam int unsigned IRQ_STALE = lmk_reg_pkg::IRQ_AID_STALE_LSB;
  localparam int unsigned LOOP_AID = 6;

  // Loop timing with aiding, from the loop section's timing table
  static int unsigned     dump_cycles = 73;
  static int unsigned     commit_cycles = 74;
  static int unsigned     drain_wait = 73;   // AID_DRAIN_WAIT and a dump's wait for its commit response

  lmk_env          env;
  lmk_track_bench  bench;
  lmk_aid_src      src;
  lmk_model_aid    aid;
  lmk_aid_hook     hook;
  string           name;
  longint unsigned stale_seen;        // model rises already matched by an interrupt

  function new(lmk_env env, lmk_track_bench bench, lmk_aid_src src = null);
    int unsigned value;
    this.env = env;
    this.name = bench.name;
    if ($value$plusargs("LOOP_DUMP_CYCLES=%d", value)) dump_cycles = value;
    if ($value$plusargs("LOOP_COMMIT_CYCLES=%d", value)) commit_cycles = value;
    if ($value$plusargs("AID_DRAIN_WAIT=%d", value)) drain_wait = value;
    if (src == null) begin
      this.src = new(env.tb, env.host, env.gen, env.fe);
      this.src.seed = $urandom;
    end else this.src = src;
    bind_bench(bench);
    if (lmk_model_aid::self_check(bench.model) != 0) fail("the aiding model fails its own worked cases");
  endfunction

  // A new bench after a reset takes over the same source
  function void bind_bench(lmk_track_bench bench);
    this.bench = bench;
    aid = bench.model.loop.aiding;
    aid.attach(bench.model);
    aid.drain_wait = drain_wait;
    bench.sb.aid = aid;
    bench.model.loop_dump_cycles = dump_cycles;
    bench.model.loop_commit_cycles = commit_cycles;
    src.listeners.delete();
    hook = new(aid);
    src.add_listener(hook);
    src.gen = env.gen;
    stale_seen = 0;
  endfunction

  task start();
    fork
      src.run();
    join_none
  endtask

  function void fail(string text);
    bench.fail(text);
  endfunction

  // REGISTERS
  task set_max_age(int unsigned ms);
    env.host.write(ADDR_CTRL, 32'(ms));
    aid.max_age = 16'(ms);
  endtask

  task enable(int unsigned slot, bit on);
    bit [1:0] resp;
    env.axil.write(env.host.slot_addr(slot, 32'h50 + 4 * LOOP_AID), 32'(on), resp);
    if (resp != RESP_OKAY) fail($sformatf("LOOP_AID write of slot %0d answered %0d", slot, resp));
    aid.enable[slot] = on;
  endtask

  task read_counters(output bit [31:0] taken, output int unsigned drops[5], output bit [31:0] status);
    bit [31:0] a;
    bit [31:0] b;
    bit [31:0] c;
    env.host.read(ADDR_TAKEN, taken);
    env.host.read(ADDR_DROP_A, a);
    env.host.read(ADDR_DROP_B, b);
    env.host.read(ADDR_DROP_C, c);
    env.host.read(ADDR_STATUS, status);
    drops = '{a[15:0], a[31:16], b[15:0], b[31:16], c[15:0]};
  endtask

  // Waits until the port is idle and every message has surely left the FIFO, then brings the
  // model up to now
  task settle();
    src.wait_idle();
    bench.model.advance(env.cycle());
    aid.sync();
    while (aid.fifo.size() > 0) begin
      if (aid.fifo[$].latest + 2 > env.cycle()) env.wait_cycles(int'(aid.fifo[$].latest + 2 - env.cycle()));
      bench.model.advance(env.cycle());
      aid.drain_until(env.cycle());
    end
  endtask

  // Counters, level and ready against the model, with the port quiet
  task check_counters(string where);
    bit [31:0] taken;
    int unsigned drops[5];
    bit [31:0] status;
    settle();
    read_counters(taken, drops, status);
    if (taken != 32'(aid.taken))
      fail($sformatf("%s: AID_TAKEN %0d, model %0d", where, taken, aid.taken));
    for (int r = 0; r < 5; r++) begin
      lmk_aid_drop_e reason = lmk_aid_drop_e'(r);
      if (drops[r] != aid.counter(reason))
        fail($sformatf("%s: %s count %0d, model %0d", where, reason.name(), drops[r], aid.counter(reason)));
    end
    if (status[6:0] != 0 || !status[8])
      fail($sformatf("%s: AID_STATUS %h with the port quiet, expected level 0 and ready", where, status));
    $display("%s: %s: taken %0d, drops range %0d idle %0d soft %0d gen %0d frame %0d", name, where, taken,
             drops[0], drops[1], drops[2], drops[3], drops[4]);
  endtask

  // Clears the counters by writes and the model with them
  task clear_counters();
    env.host.write(ADDR_TAKEN, 32'h0);
    env.host.write(ADDR_DROP_A, 32'h0);
    env.host.write(ADDR_DROP_B, 32'h0);
    env.host.write(ADDR_DROP_C, 32'h0);
    aid.taken = 0;
    aid.drops = '{0, 0, 0, 0, 0};
  endtask

  // LOOP_AID of a slot against the model, read after the slot's last dump is written
  task check_word(int unsigned slot, string where);
    bit [31:0] value;
    bit [31:0] expected;
    bit [1:0] resp;
    longint unsigned next_dump = 0;
    bench.model.advance(env.cycle());
    for (int r = 0; r < bench.model.expect_slot[slot].size(); r++)
      if (bench.model.expect_slot[slot][r].cycle > env.cycle() && next_dump == 0)
        next_dump = bench.model.expect_slot[slot][r].cycle;
    if (next_dump != 0 && next_dump < env.cycle() + 3000) env.wait_cycles(int'(next_dump - env.cycle()) + 16);
    bench.model.advance(env.cycle());
    for (int t = bench.model.loop.trace.size() - 1; t >= 0; t--) begin
      if (bench.model.loop.trace[t].slot != slot) continue;
      if (bench.model.loop.trace[t].written + 8 >= env.cycle())
        env.wait_cycles(int'(bench.model.loop.trace[t].written + 8 - env.cycle()) + 1);
      break;
    end
    aid.drain_until(env.cycle());
    env.host.read_loop_word(slot, LOOP_AID, value, resp);
    expected = bench.model.loop.word(slot, LOOP_AID);
    if (resp != RESP_OKAY) fail($sformatf("%s: LOOP_AID of slot %0d answered %0d", where, slot, resp));
    if (value != expected)
      fail($sformatf("%s: slot %0d LOOP_AID %h (enable %0d valid %0d applied %0d stale %0d gen %0d), model %h",
                     where, slot, value, value[0], value[1], value[2], value[3], value[15:8], expected));
  endtask

  // Stale interrupt against the model's rises since the last check, then cleared
  task check_stale_irq(string where);
    bit [31:0] status;
    bit expected = aid.stale_rises > stale_seen;
    env.host.read(R_IRQ_STATUS, status);
    if (status[IRQ_STALE] != expected)
      fail($sformatf("%s: IRQ_STATUS %h, AID_STALE %0d, model %0d (%0d rises in all)", where, status,
                     status[IRQ_STALE], expected, aid.stale_rises));
    if (status[IRQ_STALE]) env.host.write(R_IRQ_STATUS, 32'h1 << IRQ_STALE);
    stale_seen = aid.stale_rises;
  endtask

  // STREAM PHASE
  // Sends fall half a millisecond from the slot's dumps, so a message is never near a dump's read
  task phase_stream(lmk_aid_stream stream, real offset_ms = 0.5);
    longint unsigned sample;
    longint unsigned step = longint'($floor(stream.period_ms * 40_000.0 + 0.5));
    while (bench.model.expect_slot[stream.slot].size() == 0) begin
      env.wait_cycles(500);
      bench.model.advance(env.cycle());
    end
    sample = bench.model.expect_slot[stream.slot][$].sample_time + longint'($floor(offset_ms * 40_000.0));
    while (sample <= env.fe.strobes) sample += step;
    stream.next_sample = sample;
  endtask

  // The model decided every dump's record without an open drain
  function void check_decided();
    if (aid.ambiguous > 0) begin
      fail($sformatf("%0d aid computations had a message in the drain window of their dump, first: %s",
                     aid.ambiguous, aid.notes[0]));
    end
  endfunction

  // Commits of a slot that carried aid, fresh or not, from the model
  function int unsigned fresh_dumps(int unsigned slot);
    int unsigned count = 0;
    foreach (aid.trace[t]) if (aid.trace[t].slot == slot && aid.trace[t].fresh && aid.trace[t].aid != 0) count++;
    return count;
  endfunction

  // Aid and commits of a slot, on request
  function void print_trace(int unsigned slot, bit glonass);
    real unit = lmk_aid_src::band_rate(glonass) / 4294967296.0;
    if (!$test$plusargs("AID_DEBUG")) return;
    foreach (aid.trace[t]) begin
      lmk_aid_trace_t entry = aid.trace[t];
      if (entry.slot != slot) continue;
      foreach (bench.model.loop.trace[k]) begin
        lmk_loop_trace_t loop = bench.model.loop.trace[k];
        if (loop.slot != slot || loop.epoch != entry.epoch) continue;
        $display("%s: slot %0d epoch %0d fresh %0d q %0d aid %0.3f Hz F %0.3f Hz commit %0.3f Hz eU %0d DF %0d C/N0 %0.1f lock %0d%0d",
                 name, slot, entry.epoch, entry.fresh, entry.q, real'(entry.aid) * unit,
                 real'(entry.f_end >>> (16 + int'(glonass))) * unit, real'($signed(loop.carr_rate)) * unit, loop.eu,
                 loop.df, real'(loop.cn0) / 256.0, loop.phase_lock, loop.power_lock);
      end
    end
  endfunction

  // BUMPLESS EVENTS
  // Where aiding starts, returns, goes stale or is disabled, the committed carrier rate moves by
  // the filter's own change of F alone (to the rounding of the two shifts), and never by more than
  // the stated bound. Commits are the model's, which the scoreboard holds bit-exact to the design.
  function int unsigned check_bumpless(int unsigned slot, real bound_hz, bit glonass);
    int unsigned events = 0;
    longint bound = longint'($floor(bound_hz / lmk_aid_src::band_rate(glonass) * 4294967296.0));
    int b = glonass ? 1 : 0;
    foreach (aid.trace[t]) begin
      lmk_aid_trace_t entry = aid.trace[t];
      longint prior = 0;
      longint next = 0;
      bit have_prior = 0;
      bit have_next = 0;
      longint own;
      longint jump;
      if (entry.slot != slot || entry.fresh == entry.af_before) continue;
      foreach (bench.model.loop.trace[k]) begin
        lmk_loop_trace_t loop = bench.model.loop.trace[k];
        if (loop.slot != slot || !loop.committed) continue;
        if (loop.epoch == entry.epoch) begin
          next = longint'($signed(loop.carr_rate));
          have_next = 1;
          break;
        end
        prior = longint'($signed(loop.carr_rate));
        have_prior = 1;
      end
      if (!have_next || !have_prior) continue;
      events++;
      own = (entry.f_end >>> (16 + b)) - (entry.f_after >>> (16 + b));
      jump = next - prior;
      $display("%s: slot %0d epoch %0d aiding %s: carrier rate moves %0d (%0.3f Hz), filter %0d, aid %0d", name,
               slot, entry.epoch, entry.fresh ? "starts" : "ends", jump,
               real'(jump) * lmk_aid_src::band_rate(glonass) / 4294967296.0, own, entry.aid);
      if (jump - own > 1 || own - jump > 1)
        fail($sformatf("slot %0d epoch %0d: committed rate moves %0d across the aiding %s, the filter alone %0d",
                       slot, entry.epoch, jump, entry.fresh ? "start" : "end", own));
      if (jump > bound || -jump > bound)
        fail($sformatf("slot %0d epoch %0d: committed rate moves %0d across the aiding %s, bound %0d (%0.1f Hz)",
                       slot, entry.epoch, jump, entry.fresh ? "start" : "end", bound, bound_hz));
    end
    return events;
  endfunction

endclass

class lmk_aid_tests;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "aid_applied":    aid_applied(env, name);
      "aid_full_rate":  aid_full_rate(env, name, 3);
      "aid_drops":      aid_drops(env, name);
      "aid_stale":      aid_stale(env, name);
      "aid_rearm":      aid_rearm(env, name);
      "aid_clone_roll": aid_clone_roll(env, name);
      "aid_reset":      aid_reset(env, name);
      default: found = 1'b0;
    endcase
  endtask

  // Commits of a slot read from its shadow words after each of its dumps, against the model's
  // commit of the same target
  static task follow_commits(lmk_loop_bench bench, int unsigned slot, longint unsigned until_strobe,
                             ref int unsigned compared, input lmk_aid_agent agent, input int check_slots[$]);
    lmk_env env = bench.env;
    bit [63:0] last_b = 0;
    longint unsigned next_word_check = env.cycle() + 200_000;
    while (env.fe.strobes < until_strobe) begin
      lmk_ctx_pkg::ctx_rate_a_t a;
      lmk_ctx_pkg::ctx_rate_b_t b;
      lmk_ctx_pkg::ctx_rate_b_t b_again;
      env.wait_cycles(500);
      bench.model.advance(env.cycle());
      env.host.read_word(slot, 6, b);
      do begin
        b_again = b;
        env.host.read_word(slot, 5, a);
        env.host.read_word(slot, 6, b);
      end while (b != b_again);
      if (b != last_b) begin
        bit seen = 0;
        foreach (bench.model.loop.trace[t]) begin
          lmk_loop_trace_t entry = bench.model.loop.trace[t];
          if (entry.slot != slot || entry.target != b.target || !entry.committed) continue;
          seen = 1;
          compared++;
          if (entry.carr_rate != a.carr_rate || entry.code_rate != a.code_rate || 16'(entry.step) != b.carr_step ||
              16'(entry.code_step) != b.code_step)
            bench.fail($sformatf("slot %0d commit for epoch %0d: carrier %h code %h step %0d code step %0d, model %h %h %0d %0d",
                                 slot, b.target, a.carr_rate, a.code_rate, $signed(b.carr_step),
                                 $signed(b.code_step), entry.carr_rate, entry.code_rate, entry.step, entry.code_step));
        end
        if (!seen && b.target != 0)
          bench.fail($sformatf("slot %0d shadow holds a commit for epoch %0d that the model does not make", slot,
                               b.target));
      end
      last_b = b;
      if (agent != null && check_slots.size() > 0 && env.cycle() >= next_word_check) begin
        foreach (check_slots[k]) begin
          bench.check_loop_words(check_slots[k], "during the stream");
          agent.check_word(check_slots[k], "during the stream");
        end
        next_word_check = env.cycle() + 200_000;
      end
    end
  endtask

  static function void set_rates(lmk_sat sat, real rate_hz_per_s);
    sat.doppler_rate = rate_hz_per_s;
  endfunction

  // AIDING APPLIED ON THE TARGET EPOCH
  // Two GPS slots and a GLONASS slot on hardware loops are aided from the truth, with frequency
  // error, latency and jitter, and a third GPS slot gets the same stream with aiding disabled. The
  // first message of each slot arrives while the slot is only armed. Every dump, TIC latch and
  // error record is compared with the model, which adds the extrapolated aid to each commit, and
  // the GPS slot's commits and every slot's loop words are read against it after its dumps.
  // Simulated duration about 9 ms.
  static task aid_applied(lmk_env env, string name);
    lmk_loop_bench bench = new(env, name);
    lmk_aid_agent agent;
    lmk_aid_stream streams[4];
    lmk_model_rec observed[$];
    longint gps_start;
    longint glo_start;
    int unsigned compared = 0;
    int slots[$] = '{3, 10, 24, 40};

    void'(bench.add_gps(7, 300.0, 1800.0));
    void'(bench.add_gps(12, 610.0, -2400.0));
    void'(bench.add_glo(-3, 120.0, 900.0));
    set_rates(env.gen.sats[0], 40.0);
    set_rates(env.gen.sats[2], -25.0);
    env.max_cycles = 1_000_000;
    agent = new(env, bench);
    bench.setup();
    bench.standard_profiles();
    agent.start();
    agent.set_max_age(20);
    gps_start = bench.block_ahead(BAND_GPS, 12);
    glo_start = bench.block_ahead(BAND_GLO, 24);
    bench.arm_owned(3, bench.offset_truth(0, 0, gps_start, 1, 0.0, 0.0), 1'b1, 1'b0);
    bench.arm_owned(10, bench.offset_truth(1, 1, gps_start, 1, 0.0, 0.0), 1'b1, 1'b0);
    bench.arm_owned(24, bench.offset_truth(0, 2, gps_start, 1, 0.0, 0.0), 1'b1, 1'b0);
    bench.arm_owned(40, bench.offset_truth(2, 3, glo_start, 1, 0.0, 0.0), 1'b1, 1'b0);
    agent.enable(3, 1'b1);
    agent.enable(10, 1'b1);
    agent.enable(40, 1'b1);

    streams[0] = agent.src.add_stream(3, 0, 0);
    streams[0].latency_ms = 2.0;
    streams[0].jitter_ms = 1.0;
    streams[0].error_hz = 1.0;
    streams[1] = agent.src.add_stream(10, 1, 1);
    streams[1].latency_ms = 0.5;
    streams[2] = agent.src.add_stream(24, 0, 2);
    streams[2].latency_ms = 1.0;
    streams[3] = agent.src.add_stream(40, 2, 3);
    streams[3].latency_ms = 5.0;
    streams[3].jitter_ms = 2.0;
    streams[3].error_hz = 0.5;

    // A first message for each slot while it is armed, then the stream half a millisecond off
    // each slot's dumps
    agent.src.read_generations();
    foreach (streams[k]) agent.src.truth_message(streams[k], env.fe.strobes);
    agent.settle();
    foreach (slots[k]) agent.check_word(slots[k], "armed, before the first dump");
    foreach (streams[k]) agent.phase_stream(streams[k]);
    agent.src.start_streams();
    foreach (streams[k]) agent.phase_stream(streams[k]);
    follow_commits(bench, 3, gps_start * 256 + 8 * 40_000, compared, agent, slots);
    agent.src.streaming = 1'b0;
    agent.check_counters("end of the stream");
    foreach (slots[k]) agent.check_word(slots[k], "end of the stream");
    bench.finish(observed);
    agent.check_decided();
    if (compared < 5) bench.fail($sformatf("%0d commits of slot 3 compared", compared));
    foreach (slots[k]) begin
      int unsigned fresh = agent.fresh_dumps(slots[k]);
      $display("%s: slot %0d carried aid on %0d commits", name, slots[k], fresh);
      if (slots[k] == 24 && fresh != 0) bench.fail("slot 24 carried aid with aiding disabled");
      if (slots[k] != 24 && fresh < 5) bench.fail($sformatf("slot %0d carried aid on only %0d commits", slots[k], fresh));
    end
    if (agent.aid.taken < 20) bench.fail($sformatf("only %0d messages taken", agent.aid.taken));
    foreach (slots[k]) agent.print_trace(slots[k], slots[k] == 40);
  endtask

  // FULL RATE
  // Forty-eight slots on hardware loops at 1 ms, each aided with one message per millisecond,
  // while all of them dump every millisecond. Every message is taken, TREADY never falls after
  // the first millisecond of the stream, and every record is compared with the model.
  // Simulated duration about 2 ms more than the given stream length.
  static task aid_full_rate(lmk_env env, string name, int unsigned stream_ms);
    lmk_loop_bench bench = new(env, name);
    lmk_aid_agent agent;
    lmk_aid_stream streams[$];
    lmk_model_rec observed[$];
    longint gps_start;
    longint glo_start;
    longint unsigned first_send;
    longint unsigned watch_from;
    int unsigned low = 0;
    int unsigned stalls;

    for (int k = 0; k < 3; k++) void'(bench.add_gps(3 + 6 * k, 100.0 + 250.0 * k, -1500.0 + 1200.0 * k));
    for (int k = 0; k < 3; k++) void'(bench.add_glo(-5 + 4 * k, 60.0 + 90.0 * k, 1100.0 - 800.0 * k));
    env.max_cycles = 400_000 + 80_000 * stream_ms;
    agent = new(env, bench);
    bench.setup();
    bench.standard_profiles();
    agent.start();
    // Forty-eight arms take about 35,000 cycles
    gps_start = bench.block_ahead(BAND_GPS, 100);
    glo_start = bench.block_ahead(BAND_GLO, 200);
    for (int s = 0; s < NUM_SLOT; s++) begin
      int sat = s % 6;
      bit glonass = sat >= 3;
      bench.arm_owned(s, bench.offset_truth(sat, (s / 6) % 4, glonass ? glo_start : gps_start, 1, 0.0, 0.0),
                      1'b1, 1'b0);
    end
    for (int s = 0; s < NUM_SLOT; s++) agent.enable(s, 1'b1);
    for (int s = 0; s < NUM_SLOT; s++) begin
      lmk_aid_stream stream = agent.src.add_stream(s, s % 6, (s / 6) % 4);
      stream.latency_ms = 1.0;
      stream.jitter_ms = 0.5;
      stream.error_hz = 1.0;
      streams.push_back(stream);
    end
    // The generations do not change in this run, so they are read once
    agent.src.read_generations();
    agent.src.read_each_round = 1'b0;
    foreach (streams[k]) agent.phase_stream(streams[k]);
    agent.src.start_streams();
    foreach (streams[k]) agent.phase_stream(streams[k]);
    first_send = streams[0].next_sample;
    foreach (streams[k]) if (streams[k].next_sample < first_send) first_send = streams[k].next_sample;
    while (env.fe.strobes < first_send + 40_000) env.wait_cycles(200);
    watch_from = env.cycle();
    stalls = agent.src.stall_cycles.size();

    // TREADY from the second millisecond on, every cycle
    fork
      begin
        while (env.fe.strobes < first_send + longint'(stream_ms) * 40_000) begin
          @(posedge env.tb.clk);
          if (env.tb.aid_tready !== 1'b1) low++;
        end
      end
    join

    // Every send due in the window is made before the streams stop
    env.wait_cycles(100);
    agent.src.streaming = 1'b0;
    agent.check_counters("end of the stream");
    bench.finish(observed);
    agent.check_decided();
    $display("%s: %0d messages sent, %0d taken, %0d stall cycles in the first millisecond, %0d cycles of TREADY low after it, sends up to %0d input samples late",
             name, agent.src.messages_sent, agent.aid.taken, stalls, low, agent.src.max_lag);
    if (low != 0) bench.fail($sformatf("TREADY low on %0d cycles after the first millisecond", low));
    if (agent.aid.taken != agent.src.messages_sent)
      bench.fail($sformatf("%0d messages sent, the model takes %0d", agent.src.messages_sent, agent.aid.taken));
    if (agent.src.messages_sent < NUM_SLOT * stream_ms)
      bench.fail($sformatf("only %0d messages sent in %0d ms", agent.src.messages_sent, stream_ms));
    if (agent.src.max_lag > 4_000)
      bench.fail($sformatf("a send came %0d input samples after its time, so the source fell behind the rate",
                           agent.src.max_lag));
    foreach (streams[k])
      if (agent.fresh_dumps(streams[k].slot) == 0) bench.fail($sformatf("slot %0d never carried aid", streams[k].slot));
  endtask

  // DROPS
  // Each drop case apart from the others, with its counter and its error record: a slot out of
  // range, an idle slot, a software slot, a wrong generation, and messages of one and of three
  // beats, each followed by a good message that must be taken. Then a burst of three wrong
  // generations, and the clear of each counter by a write. Simulated duration about 4 ms.
  static task aid_drops(lmk_env env, string name);
    lmk_loop_bench bench = new(env, name);
    lmk_aid_agent agent;
    lmk_model_rec observed[$];
    longint gps_start;
    bit [31:0] word;
    bit [7:0] g;
    bit [47:0] tag;
    int unsigned errors = 0;
    int unsigned error_count = 0;

    void'(bench.add_gps(5, 200.0, 1300.0));
    void'(bench.add_gps(9, 700.0, -600.0));
    env.max_cycles = 600_000;
    agent = new(env, bench);
    bench.setup();
    bench.standard_profiles();
    agent.start();
    gps_start = bench.block_ahead(BAND_GPS, 12);
    bench.arm_owned(5, bench.offset_truth(0, 0, gps_start, 1, 0.0, 0.0), 1'b1, 1'b0);
    bench.arm_owned(6, bench.offset_truth(1, 1, gps_start, 1, 0.0, 0.0), 1'b0, 1'b0);
    while (env.fe.strobes < gps_start * 256 + 60_000) env.wait_cycles(1000);

    agent.src.read_generation(5, word);
    g = word[15:8];
    agent.check_word(5, "before the drops");
    agent.check_word(6, "before the drops");
    agent.check_word(7, "before the drops");

    // One case at a time, half a millisecond from slot 5's dumps
    for (int c = 0; c < 7; c++) begin
      string what;
      wait_off_dumps(bench, agent, 5);
      tag = 48'(env.fe.strobes);
      case (c)
        0: begin what = "good"; agent.src.send(8'd5, g, tag, 32'h0001_2345, 32'h0000_0100); end
        1: begin what = "range"; agent.src.send(8'd52, g, tag, 32'h1, 32'h0); end
        2: begin what = "idle"; agent.src.send(8'd7, 8'd0, tag, 32'h2, 32'h0); end
        3: begin what = "software slot"; agent.src.read_generation(6, word);
                 agent.src.send(8'd6, word[15:8], tag, 32'h3, 32'h0); end
        4: begin what = "generation"; agent.src.send(8'd5, g + 8'd1, tag, 32'h4, 32'h0); end
        5: begin what = "one beat"; agent.src.send_one_beat(8'd5, g, tag);
                 agent.src.send(8'd5, g, tag, 32'h0002_0000, 32'hFFFF_FF00); end
        6: begin what = "three beats"; agent.src.send_three_beats(8'd5, g, tag, 32'h5, 32'h6);
                 agent.src.send(8'd5, g, tag, 32'h0003_0000, 32'h0000_0040); end
      endcase
      agent.check_counters(what);
      agent.check_word(5, what);
      env.wait_cycles(3000);
    end

    // Three wrong generations back to back, then a good one
    wait_off_dumps(bench, agent, 5);
    tag = 48'(env.fe.strobes);
    for (int k = 0; k < 3; k++) agent.src.send(8'd5, g - 8'd1 - 8'(k), tag, 32'h7, 32'h0);
    agent.src.send(8'd5, g, tag, 32'h0004_0000, 32'h0);
    agent.check_counters("burst of generations");

    // Any write clears a counter pair
    env.host.write(lmk_aid_agent::ADDR_DROP_A, 32'hFFFF_FFFF);
    agent.aid.drops[AID_DROP_RANGE] = 0;
    agent.aid.drops[AID_DROP_IDLE] = 0;
    agent.check_counters("after a clear of DROP_A");
    env.host.write(lmk_aid_agent::ADDR_DROP_B, 32'h0);
    agent.aid.drops[AID_DROP_SOFT] = 0;
    agent.aid.drops[AID_DROP_GEN] = 0;
    env.host.write(lmk_aid_agent::ADDR_DROP_C, 32'h1);
    agent.aid.drops[AID_DROP_FRAME] = 0;
    env.host.write(lmk_aid_agent::ADDR_TAKEN, 32'h1);
    agent.aid.taken = 0;
    agent.check_counters("after a clear of every counter");
    wait_off_dumps(bench, agent, 5);
    agent.src.send(8'd63, g, 48'(env.fe.strobes), 32'h8, 32'h0);
    agent.check_counters("a range drop after the clear");

    bench.finish(observed);
    agent.check_decided();
    foreach (observed[o]) begin
      if (observed[o].kind != REC_ERROR || observed[o].aux != ERR_AID_DROP) continue;
      errors++;
      error_count += observed[o].word[0];
      $display("%s: error record code %0d count %0d at input sample %0d", name, observed[o].aux,
               observed[o].word[0], observed[o].sample_time);
      if (observed[o].word[0] == 0) bench.fail("an aiding error record counts no drop");
    end
    if (error_count != agent.aid.pulses)
      bench.fail($sformatf("error records count %0d drops, the model %0d", error_count, agent.aid.pulses));
    if (errors < 7) bench.fail($sformatf("%0d aiding error records for 7 separate drop cases and a burst", errors));
  endtask

  // Waits for a point half a millisecond from the slot's dumps
  static task wait_off_dumps(lmk_loop_bench bench, lmk_aid_agent agent, int unsigned slot);
    lmk_env env = bench.env;
    longint unsigned last;
    bench.model.advance(env.cycle());
    if (bench.model.expect_slot[slot].size() == 0) return;
    last = bench.model.expect_slot[slot][$].sample_time;
    while ((env.fe.strobes - last) % 40_000 < 15_000 || (env.fe.strobes - last) % 40_000 > 25_000)
      env.wait_cycles(200);
  endtask

  // STALE, RETURN AND DISABLE
  // A GPS slot aided every millisecond with a maximum age of 3 ms. The stream stops, so the aid
  // goes stale, the loop holds the last aided rate and raises AID_STALE. It then returns, and the
  // slot's aiding is disabled in the end. Each event must leave the committed carrier rate where
  // the filter alone takes it, and move it by 50 Hz at most, against an aid of about 2.1 kHz that
  // a bump would add or take away. The events fall in the pull-in, where the filter's own step
  // reaches about 12 Hz. Simulated duration about 12 ms.
  static task aid_stale(lmk_env env, string name);
    lmk_loop_bench bench = new(env, name);
    lmk_aid_agent agent;
    lmk_aid_stream stream;
    lmk_model_rec observed[$];
    longint gps_start;
    longint unsigned base;
    int unsigned compared = 0;
    int unsigned events;
    int slots[$] = '{3};
    int none[$];

    void'(bench.add_gps(14, 420.0, 2100.0));
    set_rates(env.gen.sats[0], 60.0);
    env.max_cycles = 1_300_000;
    agent = new(env, bench);
    bench.setup();
    bench.standard_profiles();
    agent.start();
    agent.set_max_age(3);
    gps_start = bench.block_ahead(BAND_GPS, 12);
    bench.arm_owned(3, bench.offset_truth(0, 0, gps_start, 1, 0.0, 0.0), 1'b1, 1'b0);
    agent.enable(3, 1'b1);
    stream = agent.src.add_stream(3, 0, 0);
    stream.latency_ms = 0.25;
    stream.error_hz = 0.5;
    agent.src.read_generations();
    agent.src.truth_message(stream, env.fe.strobes);
    agent.src.start_streams();
    agent.phase_stream(stream);
    base = gps_start * 256;

    // Aided, then the stream stops and the aid ages out
    follow_commits(bench, 3, base + 3 * 40_000, compared, agent, slots);
    agent.check_stale_irq("while aided");
    stream.on = 1'b0;
    follow_commits(bench, 3, base + 8 * 40_000, compared, null, none);
    agent.settle();
    agent.check_word(3, "stale");
    agent.check_stale_irq("stale");

    // Return, then disable
    agent.phase_stream(stream);
    stream.on = 1'b1;
    follow_commits(bench, 3, base + 10 * 40_000, compared, null, none);
    agent.check_word(3, "returned");
    agent.check_stale_irq("returned");
    wait_off_dumps(bench, agent, 3);
    agent.enable(3, 1'b0);
    follow_commits(bench, 3, base + 12 * 40_000, compared, null, none);
    agent.src.streaming = 1'b0;
    agent.check_word(3, "disabled");
    agent.check_stale_irq("disabled");
    agent.check_counters("end");
    bench.finish(observed);
    agent.check_decided();
    events = agent.check_bumpless(3, 50.0, 1'b0);
    if (events < 3) bench.fail($sformatf("%0d aiding starts and ends with a commit before them, expected 3", events));
    if (agent.aid.stale_rises != 1) bench.fail($sformatf("the model raises ST %0d times, expected once", agent.aid.stale_rises));
    if (compared < 8) bench.fail($sformatf("%0d commits compared", compared));
  endtask

  // RE-ARM WITH STALE MESSAGES (LW-3)
  // Slot 5 is aided on one GPS satellite, disabled and armed again on another. Messages of the
  // first satellite, with the generations that software held before the arm, keep coming while
  // the slot is idle and after the arm. None may apply: those taken while the slot is idle are
  // IDLE drops, the rest GEN drops, the record is no longer valid after the arm and the new
  // generation's dumps carry no aid until a message with its own generation arrives.
  // Simulated duration about 9 ms.
  static task aid_rearm(lmk_env env, string name);
    lmk_loop_bench bench = new(env, name);
    lmk_aid_agent agent;
    lmk_aid_stream old_stream;
    lmk_aid_stream new_stream;
    lmk_model_rec observed[$];
    longint gps_start;
    longint unsigned armed_cycle;
    bit [7:0] old_gen;
    bit [31:0] word;
    int unsigned gen_drops;
    int unsigned idle_drops;

    void'(bench.add_gps(3, 250.0, 2600.0));
    void'(bench.add_gps(17, 800.0, -1900.0));
    env.max_cycles = 1_100_000;
    agent = new(env, bench);
    bench.setup();
    bench.standard_profiles();
    agent.start();
    gps_start = bench.block_ahead(BAND_GPS, 12);
    bench.arm_owned(5, bench.offset_truth(0, 0, gps_start, 1, 0.0, 0.0), 1'b1, 1'b0);
    agent.enable(5, 1'b1);
    old_stream = agent.src.add_stream(5, 0, 0);
    old_stream.latency_ms = 0.5;
    agent.src.read_generations();
    agent.src.start_streams();
    agent.phase_stream(old_stream);
    while (env.fe.strobes < gps_start * 256 + 3 * 40_000) env.wait_cycles(1000);
    old_gen = agent.src.slot_gen[5];
    old_stream.on = 1'b0;
    agent.settle();
    agent.check_word(5, "aided on the first satellite");

    // Disabled: the old stream goes on with the generation it holds
    bench.stop_slot(5);
    agent.settle();
    agent.check_word(5, "idle");
    for (int k = 0; k < 3; k++) agent.src.send(8'd5, old_gen, 48'(env.fe.strobes), 32'h0100_0000, 32'h0);
    agent.check_counters("messages for the idle slot");
    idle_drops = agent.aid.drops[AID_DROP_IDLE];

    // Armed again on the second satellite, ten messages of the first with the old generation and
    // two with the idle one, before its first dump
    bench.arm_owned(5, bench.offset_truth(1, 0, bench.block_ahead(BAND_GPS, 12), 1, 0.0, 0.0), 1'b1, 1'b0);
    armed_cycle = env.cycle();
    env.wait_cycles(200);
    for (int k = 0; k < 10; k++) agent.src.truth_message(old_stream, env.fe.strobes);
    agent.src.send(8'd5, old_gen + 8'd1, 48'(env.fe.strobes), 32'h0100_0000, 32'h0);
    agent.src.send(8'd5, old_gen + 8'd1, 48'(env.fe.strobes), 32'h0100_0000, 32'h0);
    agent.check_counters("stale messages after the arm");
    gen_drops = agent.aid.drops[AID_DROP_GEN];
    agent.src.read_generation(5, word);
    if (word[15:8] != old_gen + 8'd2)
      bench.fail($sformatf("generation after a disable and an arm is %0d, expected %0d", word[15:8], old_gen + 8'd2));
    if (word[1]) bench.fail("the record is still valid after the arm");
    agent.check_word(5, "after the arm");

    // Two dumps of the new generation without aid, then its own stream
    begin
      int unsigned known = agent.aid.trace.size();
      while (env.fe.strobes < (bench.model.slots[5].start_block + 4) * 256 + 2 * 40_000) env.wait_cycles(1000);
      bench.model.advance(env.cycle());
      for (int t = known; t < agent.aid.trace.size(); t++)
        if (agent.aid.trace[t].slot == 5 && agent.aid.trace[t].fresh)
          bench.fail($sformatf("the new generation's dump of epoch %0d carried aid", agent.aid.trace[t].epoch));
    end
    new_stream = agent.src.add_stream(5, 1, 0);
    new_stream.latency_ms = 0.5;
    agent.src.read_generations();
    agent.phase_stream(new_stream);
    while (env.fe.strobes < (bench.model.slots[5].start_block) * 256 + 6 * 40_000) env.wait_cycles(1000);
    agent.src.streaming = 1'b0;
    agent.check_word(5, "aided on the second satellite");
    agent.check_counters("end");
    bench.check_loop_words(5, "end");
    bench.finish(observed);
    agent.check_decided();
    $display("%s: %0d IDLE drops while disabled, %0d GEN drops after the arm on cycle %0d", name, idle_drops,
             gen_drops, armed_cycle);
    if (idle_drops != 3) bench.fail($sformatf("%0d IDLE drops while disabled, expected 3", idle_drops));
    if (gen_drops != 12) bench.fail($sformatf("%0d GEN drops after the arm, expected 12", gen_drops));
    if (agent.fresh_dumps(5) == 0) bench.fail("slot 5 never carried aid");
    foreach (agent.aid.applied[5][m])
      if (agent.aid.applied[5][m].cycle > armed_cycle && agent.aid.applied[5][m].generation != old_gen + 8'd2)
        bench.fail($sformatf("a message of generation %0d entered the record after the arm",
                             agent.aid.applied[5][m].generation));
  endtask

  // CLONE OF AN AIDED SLOT DURING ROLL (LW-2)
  // A GPS slot aided from the roll truth at antenna 0 is cloned onto antenna 1 during the 4 rpm
  // roll. The target takes the source's record, enable flag and loop aid with its integrators, so
  // its first update commits the aided rate plus the offset. The target must reach phase lock
  // within 20 ms of its start, and every record of both slots equals the model's. The run ends two
  // dumps after the lock. Simulated duration about 14 ms.
  static task aid_clone_roll(lmk_env env, string name);
    lmk_acq_bench bench = new(env, name, 1'b1);
    lmk_aid_agent agent;
    lmk_aid_stream source_stream;
    lmk_aid_stream target_stream;
    lmk_model_rec observed[$];
    lmk_model_clone_e predicted;
    lmk_track_arm_t arm;
    bit [1:0] resp;
    bit [3:0] status;
    bit [31:0] lock;
    bit [31:0] word;
    int code_offset;
    int carr_offset;
    int freq_offset;
    longint start;
    longint unsigned target_start;
    longint unsigned locked_at = 0;

    void'(bench.add_gps(19, 812.25, 2400.0));
    env.gen.sats[0].cn0 = 45.0;
    env.gen.sats[0].azimuth = 0.6;
    env.max_cycles = 2_600_000;
    agent = new(env, bench);
    bench.setup();
    bench.pull_in_profile(0);
    agent.start();
    start = bench.block_ahead(BAND_GPS, 8);
    arm = bench.truth(0, 0, start, 1);
    bench.arm_owned(4, arm, 1'b1);
    agent.enable(4, 1'b1);
    source_stream = agent.src.add_stream(4, 0, 0);
    source_stream.latency_ms = 1.0;
    source_stream.error_hz = 1.0;
    agent.src.read_generations();
    agent.src.truth_message(source_stream, env.fe.strobes);
    agent.src.start_streams();
    agent.phase_stream(source_stream);
    while (env.fe.strobes < start * 256 + 5 * 40_000) env.wait_cycles(2000);

    // The source's stream pauses over the clone, so the copied record is the model's
    source_stream.on = 1'b0;
    agent.settle();
    bench.geometry_offsets(0, 0, 1, env.fe.strobes + 2000, code_offset, carr_offset, freq_offset);
    bench.wait_round_offset(100);
    bench.clone(bench.clone_request(4, 17, 1, code_offset, carr_offset, freq_offset, 1, 0), predicted, resp);
    bench.finish_clone(status);
    if (!status[1]) begin
      bench.fail("the clone did not end done");
      return;
    end
    bench.clone_loops();
    agent.src.read_generation(17, word);
    if (!word[0] || !word[1])
      bench.fail($sformatf("target LOOP_AID %h after the clone: enable and valid expected from the source", word));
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
    source_stream.on = 1'b1;
    agent.phase_stream(source_stream);
    target_stream = agent.src.add_stream(17, 0, 1);
    target_stream.latency_ms = 1.0;
    target_stream.error_hz = 1.0;
    while (env.fe.strobes < target_start + 40_000) env.wait_cycles(2000);
    agent.phase_stream(target_stream);

    // Until phase lock and two dumps after it, at most 20 ms from the target's start
    while (env.fe.strobes < target_start + 20 * 40_000) begin
      env.wait_cycles(8000);
      bench.loop_lock(17, lock);
      if ($test$plusargs("AID_DEBUG")) $display("%s: input sample %0d target LOOP_LOCK %h", name, env.fe.strobes, lock);
      if (lock[0] && locked_at == 0 && env.fe.strobes > target_start) locked_at = env.fe.strobes;
      if (locked_at != 0 && env.fe.strobes > locked_at + 2 * 40_000) break;
    end
    agent.src.streaming = 1'b0;
    begin
      real ms = locked_at > 0 ? real'(locked_at - target_start) / 40_000.0 : -1.0;
      $display("FIGURE aid_clone_lock_ms %0.2f (limit 20)", ms);
      if (locked_at == 0) bench.fail("the aided target has no phase lock 20 ms after its start");
    end
    agent.check_counters("end");
    bench.finish_acq(observed);
    agent.check_decided();
    if (agent.fresh_dumps(17) == 0) bench.fail("the target never carried aid");
    foreach (agent.aid.trace[t]) begin
      if (agent.aid.trace[t].slot != 17) continue;
      if (!agent.aid.trace[t].fresh)
        bench.fail($sformatf("the target's first dump (epoch %0d) carried no aid, so the clone dropped it",
                             agent.aid.trace[t].epoch));
      break;
    end
    bench.check_epochs(observed, 4, 17, GPS_CODE_LEN);
    agent.print_trace(4, 1'b0);
    agent.print_trace(17, 1'b0);
  endtask

  // RESET IN MID-STREAM
  // A reset falls between the two beats of a message. The source holds the first beat of a full
  // message on the port from the first cycle after the reset: TREADY stays low through the reset
  // and the loops' clear, and the message is then taken whole and dropped for its idle slot, with
  // no framing error for the message cut by the reset. The slot is then armed again and aided.
  // Simulated duration about 5 ms.
  static task aid_reset(lmk_env env, string name);
    lmk_loop_bench bench = new(env, name);
    lmk_loop_bench again;
    lmk_aid_agent agent;
    lmk_aid_stream stream;
    lmk_model_rec observed[$];
    longint gps_start;
    longint unsigned released;
    longint unsigned first_ready = 0;
    longint unsigned first_taken = 0;
    longint unsigned taken_before;
    bit [31:0] word;

    void'(bench.add_gps(11, 330.0, 1500.0));
    env.max_cycles = 800_000;
    agent = new(env, bench);
    bench.setup();
    bench.standard_profiles();
    agent.start();
    gps_start = bench.block_ahead(BAND_GPS, 12);
    bench.arm_owned(2, bench.offset_truth(0, 0, gps_start, 1, 0.0, 0.0), 1'b1, 1'b0);
    agent.enable(2, 1'b1);
    stream = agent.src.add_stream(2, 0, 0);
    agent.src.read_generations();
    agent.src.truth_message(stream, env.fe.strobes);
    agent.src.start_streams();
    agent.phase_stream(stream);
    while (env.fe.strobes < gps_start * 256 + 3 * 40_000) env.wait_cycles(1000);
    agent.src.streaming = 1'b0;
    agent.check_counters("before the reset");
    agent.check_word(2, "before the reset");
    if (agent.aid.taken < 2) bench.fail($sformatf("%0d messages taken before the reset", agent.aid.taken));

    // A message whose second beat waits, and the reset in the gap
    agent.src.gap_percent = 0;
    agent.src.send_one_beat(8'd2, agent.src.slot_gen[2], 48'(env.fe.strobes));
    agent.src.queue[$].last[0] = 1'b0;
    taken_before = agent.src.beats_taken;
    while (agent.src.beats_taken == taken_before) @(posedge env.tb.clk);
    env.fe.listeners.delete();
    @(posedge env.tb.clk);
    #1;
    env.tb.rst_n = 1'b0;
    env.axil.abort();
    env.fe.period = 32'hFFFF_FFFF;
    agent.src.abort();
    agent.src.send(8'd2, 8'd0, 48'd0, 32'h0005_0000, 32'h0);
    fork
      begin
        repeat (8) begin
          @(posedge env.tb.clk);
          if (env.tb.aid_tready !== 1'b0) bench.fail("TREADY high in reset");
        end
      end
    join
    @(posedge env.tb.clk);
    env.tb.rst_n <= 1'b1;
    env.host.rd_index = 0;
    released = env.cycle();

    // New bench and model from the reset on; the source's beat waits on the port
    env.gen.sats.delete();
    again = new(env, name);
    void'(again.add_gps(11, 330.0, 1500.0));
    agent.bind_bench(again);
    agent.aid.beats = 0;
    fork
      begin
        while (first_taken == 0 && env.cycle() < released + 20_000) begin
          @(posedge env.tb.clk);
          if (env.tb.aid_tready === 1'b1 && first_ready == 0) first_ready = env.cycle();
          if (env.tb.aid_tready === 1'b1 && env.tb.aid_tvalid === 1'b1) first_taken = env.cycle();
        end
      end
    join_none
    again.setup(1'b1, 1'b0);
    again.standard_profiles();
    env.wait_cycles(200);
    $display("%s: reset released on cycle %0d, TREADY first high on cycle %0d, first beat taken on cycle %0d", name,
             released, first_ready, first_taken);
    if (first_ready == 0) bench.fail("TREADY never rose after the reset");
    else if (first_ready < released + 48)
      bench.fail($sformatf("TREADY rose %0d cycles after the reset, before the loops' clear of 48 slots",
                           first_ready - released));
    agent.check_counters("after the reset");
    if (agent.aid.drops[AID_DROP_IDLE] != 1 || agent.aid.drops[AID_DROP_FRAME] != 0)
      again.fail("the message after the reset is not one IDLE drop");
    agent.src.read_generation(2, word);
    if (word != 0) again.fail($sformatf("slot 2 LOOP_AID %h after the reset, expected zero", word));

    // Armed and aided again
    gps_start = again.block_ahead(BAND_GPS, 12);
    again.arm_owned(2, again.offset_truth(0, 0, gps_start, 1, 0.0, 0.0), 1'b1, 1'b0);
    agent.enable(2, 1'b1);
    agent.src.streams.delete();
    stream = agent.src.add_stream(2, 0, 0);
    agent.src.read_generations();
    agent.src.truth_message(stream, env.fe.strobes);
    agent.src.start_streams();
    agent.phase_stream(stream);
    while (env.fe.strobes < gps_start * 256 + 3 * 40_000) env.wait_cycles(1000);
    agent.src.streaming = 1'b0;
    agent.check_counters("aided after the reset");
    agent.check_word(2, "aided after the reset");
    again.finish(observed);
    agent.check_decided();
    if (agent.fresh_dumps(2) == 0) again.fail("slot 2 never carried aid after the reset");
  endtask

endclass
