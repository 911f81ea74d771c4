// Closed-loop testbench of the tracking loops around the shared engine model.
module tb_loop_closed;
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import loop_closed_pkg::*;

  localparam longint unsigned WATCHDOG_DEFAULT = 400_000_000;
  localparam int unsigned BUDGET = 400;
  localparam int unsigned QUEUE_LIMIT = 96;
  localparam int unsigned COMMIT_WAIT = 5000;
  localparam int unsigned IDLE_LATENCY = 74;
  localparam int unsigned DYNAMIC_LOSS_MS = 500;
  localparam int unsigned PULL_IN_MS = 800;
  localparam real CN0_ERROR_DB = 2.0;
  localparam int unsigned PULL_IN_LOSS_MS = 100;
  localparam int unsigned LOSS_DETECT_MS = 100;  // both flags clear within this and two dumps
  localparam int unsigned PROBE_DUMPS = 40;
  localparam real LOCK_THRESHOLD_DB = 26.0;
  localparam real PHASE_SHARE = 0.9;

  int errors = 0;

  // RUN OPTIONS
  int unsigned seed0;
  bit          full;
  bit          trace;
  bit          prompt_log;
  int          system_only;   // 0 GPS, 1 GLONASS, -1 both
  int unsigned seeds_given;
  int unsigned length_only;   // one integration length in the per-length campaigns, 0 for all
  string       only;

  function automatic void fail(string text);
    errors++;
    $display("%%Error: %0t %s", $time, text);
  endfunction

  `include "loop/loop_harness.svh"

  // PROFILES
  // Pull-in (0) and dynamic (1) as tabled in the loop specification
  function automatic loop_cfg_t profiles();
    loop_cfg_t c = '0;
    c.profile[0].pll_order = 2'd2;
    c.profile[0].fll = 1'b1;
    c.profile[0].pll_k[0] = 762921;
    c.profile[0].pll_k[1] = 942405;
    c.profile[0].pll_k[2] = 0;
    c.profile[0].fll_k[0] = 64949878;
    c.profile[0].fll_k[1] = 0;
    c.profile[0].dll_k = 879609;
    c.profile[1].pll_order = 2'd3;
    c.profile[1].ambiguity = 1'b1;
    c.profile[1].fll = 1'b1;
    c.profile[1].pll_k[0] = 4658893;
    c.profile[1].pll_k[1] = 11457992;
    c.profile[1].pll_k[2] = 101799;
    c.profile[1].fll_k[0] = 10687488;
    c.profile[1].fll_k[1] = 16888;
    c.profile[1].dll_k = 109951;
    c.profile[0].lock_threshold = 6656;
    c.profile[0].loss_time = 100;
    c.profile[1].lock_threshold = 6656;
    c.profile[1].loss_time = DYNAMIC_LOSS_MS;
    // 10 ms and 20 ms tracking for the C/N0 table: PLL 10 and 8 Hz, FLL 1 Hz, DLL 0.5 Hz
    for (int p = 2; p < 4; p++) begin
      c.profile[p].pll_order = 2'd3;
      c.profile[p].ambiguity = 1'b1;
      c.profile[p].fll = 1'b1;
      c.profile[p].dll_k = 109951;
      c.profile[p].lock_threshold = 6656;
      c.profile[p].loss_time = DYNAMIC_LOSS_MS;
    end
    c.profile[2].pll_k[0] = 3610717;
    c.profile[2].pll_k[1] = 3203816;
    c.profile[2].pll_k[2] = 9827;
    c.profile[2].fll_k[0] = 5343744;
    c.profile[2].fll_k[1] = 4222;
    c.profile[3].pll_k[0] = 4820072;
    c.profile[3].pll_k[1] = 3106451;
    c.profile[3].pll_k[2] = 7297;
    c.profile[3].fll_k[0] = 5071525;
    c.profile[3].fll_k[1] = 3953;
    return c;
  endfunction

  // ENGINES
  engine_model     model;

  // COMMIT PORT AND MONITORS
  // Ready is random, and every commit taken is answered four to six cycles later, as the
  // scheduler does. The scheduler's refusal rules are checked by the engine model.
  typedef struct {
    dump_t           dump;
    longint unsigned cycle;
    bit              idle;    // nothing queued, processed or owed when taken
  } taken_t;

  taken_t          taken[$];
  int unsigned     outstanding = 0;
  int unsigned     queue_peak = 0;
  int unsigned     latency_max = 0;
  int unsigned     latency_min = 0;
  int unsigned     idle_late = 0;
  int unsigned     service_max = 0;
  int unsigned     commits_seen = 0;
  int unsigned     refusals = 0;
  int unsigned     lost_pulses = 0;
  int unsigned     drops = 0;
  bit              offered = 0;

  // The engine model applies the scheduler's refusal rules, and a response comes four to six cycles
  // after an accepted commit.
  function automatic bit refuse_commit(rate_commit_t c);
    bit ok = model != null && model.take_rate(c);
    if (!ok) begin
      refusals++;
      fail($sformatf("commit of slot %0d generation %0d refused by the scheduler rules", c.slot,
                     c.generation));
    end
    return !ok;
  endfunction

  function automatic int unsigned response_delay(bit refused);
    return refused ? 3 : 3 + $urandom_range(2);
  endfunction

  function automatic void commit_taken(rate_commit_t c);
    offered = 0;
  endfunction

  initial ready_percent = 75;

  always @(posedge clk) begin
    cycle_count++;
    answer_response();
    if (!rst_n) begin
      offered = 0;
    end else begin

      if (dump_take && dump.valid) begin
        taken_t t;
        t.dump = dump;
        t.cycle = cycle_count;
        t.idle = outstanding == 0 && rsp_wait < 0 && !commit.valid;
        taken.push_back(t);
        outstanding++;
        if (outstanding > queue_peak) queue_peak = outstanding;
      end

      if (commit.valid && !offered) begin
        taken_t t;
        int unsigned latency;
        int unsigned service;
        longint unsigned start;
        offered = 1;
        commits_seen++;
        if (taken.size() == 0) fail($sformatf("commit for slot %0d without a dump", commit.slot));
        else begin
          t = taken.pop_front();
          outstanding--;
          latency = int'(cycle_count - t.cycle);
          start = (t.cycle > last_rsp_cycle) ? t.cycle : last_rsp_cycle;
          service = int'(cycle_count - start);
          if (latency > latency_max) latency_max = latency;
          if (latency_min == 0 || latency < latency_min) latency_min = latency;
          if (t.idle && latency != IDLE_LATENCY) begin
            idle_late++;
            if (idle_late <= 3)
              fail($sformatf("slot %0d commit %0d cycles after its dump was taken by an idle unit, expected %0d (loop specification, Timing)",
                             commit.slot, latency, IDLE_LATENCY));
          end
          if (service > service_max) service_max = service;
          check_commit(t.dump, commit);
          if (trace) $display("trace commit slot %0d epoch %0d latency %0d service %0d outstanding %0d", commit.slot,
                              t.dump.epoch, latency, service, outstanding);
        end
      end

      answer_accept();

      if (lock_lost) lost_pulses++;
      if (overflow) drops++;
    end
  end

  // Commit fields that follow from the dump alone
  function automatic void check_commit(dump_t d, rate_commit_t c);
    if (c.slot != d.slot || c.generation != d.generation)
      fail($sformatf("commit slot %0d gen %0d for a dump of slot %0d gen %0d", c.slot,
                     c.generation, d.slot, d.generation));
    if (c.rate_b.target != d.epoch + 32'(d.setting.int_len))
      fail($sformatf("slot %0d commit target %0d, expected epoch %0d + %0d (loop specification, Commit)",
                     c.slot, c.rate_b.target, d.epoch, d.setting.int_len));
    if (c.rate_b.code_step[15])
      fail($sformatf("slot %0d commit with a negative code step (rate_b %h), where P >>> 33 cannot be below 0 (loop specification, Filters)",
                     c.slot, c.rate_b));
  endfunction

  // BUS AND REGISTER DRIVERS
  task automatic reset_unit();
    dump = '0;
    dump_take = 1'b0;
    clone = '0;
    reg_req = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    taken.delete();
    outstanding = 0;
    queue_peak = 0;
    latency_max = 0;
    latency_min = 0;
    idle_late = 0;
    service_max = 0;
    commits_seen = 0;
    refusals = 0;
    lost_pulses = 0;
    drops = 0;
    last_rsp_cycle = 0;
    model = null;
    wait (init_done);
    @(negedge clk);
  endtask

  // Clocks until every dump taken has its commit answered
  task automatic drain();
    int unsigned wait_cycles = 0;
    while ((outstanding > 0 || commit.valid || rsp_wait >= 0) && wait_cycles < COMMIT_WAIT * 64) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (outstanding > 0) fail($sformatf("%0d dumps without a commit after %0d cycles", outstanding, wait_cycles));
  endtask

  // TRACKING RUN
  typedef struct {
    band_e       band;
    bit          noise;
    real         cn0;
    real         accel;         // m/s^2 at step_ms
    int unsigned step_ms;
    int unsigned pull_ms;       // time in the pull-in profile, 0 = stays there
    int unsigned total_ms;
    int unsigned window_ms;     // start of the slip and lock window
    int unsigned time_from_ms;  // transmission-time window
    int unsigned time_ms;
    real         code_error;    // chips at arm
    real         freq_error;    // Hz at arm
    real         phase_error;   // cycles at arm
    int          sign;          // of the arm errors, 0 for random
    int unsigned cn0_from_ms;   // start of the C/N0 readings, 0 for none
    int unsigned int_len;       // ms after the switch
    int          fdma;          // GLONASS channel, below -8 for random
    int unsigned loss_ms;       // the signal goes at this time, 0 for never
    bit          probe;         // read C/N0 on every dump for the reading after phase lock
    bit          settle;        // with probe, also find three readings in a row within 2 dB
  } run_cfg_t;

  typedef struct {
    int unsigned slips;
    real         phase_peak;    // cycles from the reference
    real         phase_sigma;
    int unsigned lock_off;      // dumps in the window without phase or power lock
    real         unlocked_peak; // longest stretch without lock in the window, s
    int unsigned lost;          // lock_lost_o pulses in the window, and unlocked at the end
    real         time_mean;     // ns
    real         time_sigma;
    real         time_peak;
    real         time_rms;      // about the truth
    real         code_sigma;    // chips
    int unsigned dumps;
    int unsigned latency;
    real         cn0_end;
    int          amb_end;
    real         lock_time;     // first phase and power lock after the last loss, s, or -1
    real         cn0_mean;      // C/N0 readings in the window, dB-Hz
    int unsigned window_dumps;  // dump reads in the window
    int unsigned phase_on;      // of them with phase lock
    int unsigned power_on;      // of them with power lock
    bit          held;          // phase and power lock on the last read before the loss
    real         phase_clear;   // first read without phase lock after the loss, s from the loss, or -1
    real         power_clear;
    real         lost_after;    // first read with the lost flag after the loss, s, or -1
    real         cn0_probe;     // reading PROBE_DUMPS dumps after the first phase lock at the final length, or -1
    int          cn0_settle;    // dumps after that phase lock to the third reading in a row within 2 dB, or -1
  } run_result_t;

  function automatic real arm_sign(int sign);
    if (sign != 0) return sign > 0 ? 1.0 : -1.0;
    return $urandom_range(1) ? 1.0 : -1.0;
  endfunction

  function automatic string system_name(band_e band);
    return band == BAND_GPS ? "GPS" : "GLONASS";
  endfunction

  task automatic run_track(input run_cfg_t rc, input int unsigned seed, output run_result_t res);
    band_signal      sig;
    int unsigned     slot;
    iq_t             samples[BLOCK_LEN];
    dump_t           dumps[$];
    latch_rec_t      latches[$];
    longint unsigned tic_period;
    longint unsigned tic_offset;
    longint          blocks;
    bit              switched = 0;
    stat             phase = new();
    stat             ttime = new();
    stat             code = new();
    real             ref_phase = 0.0;
    bit              have_ref = 0;
    real             window_sum = 0.0;
    int unsigned     window_n = 0;
    int              window_level = 0;
    int unsigned     window_latches;
    int unsigned     lost_at_window = 0;
    real             carr_hz;
    real             arm_chips;
    real             arm_cycles;
    real             arm_code_hz;
    real             unlocked_since = -1.0;
    logic [31:0]     last_word = '0;
    bit              in_window = 0;
    logic [31:0]     word;
    real             locked_since = -1.0;
    int unsigned     lost_seen = 0;
    real             cn0_sum = 0.0;
    int unsigned     cn0_n = 0;
    real             loss_time = -1.0;
    int unsigned     probe_count = 0;
    int unsigned     probe_row = 0;

    void'($urandom(seed));
    reset_unit();
    slot = $urandom_range(NUM_SLOT - 1);
    if (rc.band == BAND_GPS) sig = new(BAND_GPS, 1 + $urandom_range(31), 0);
    else sig = new(BAND_GLO, 1, rc.fdma < -8 ? int'($urandom_range(13)) - 7 : rc.fdma);
    sig.noise = rc.noise;
    sig.cn0 = rc.cn0;
    sig.ttx0 = 0.7 + $urandom_range(999_999) * 1.0e-9 * 20.0;
    sig.speed = (real'($urandom_range(1600)) - 800.0);
    sig.phase0 = $urandom_range(999) / 1000.0;
    sig.accel = ($urandom_range(1) ? 1.0 : -1.0) * rc.accel;
    sig.step_time = rc.step_ms * 1.0e-3;
    sig.random_data((rc.total_ms + 2000) / 20 + 100);

    // The code rate is armed from the carrier estimate, as after a search
    carr_hz = sig.carrier_hz(0.0) + rc.freq_error * arm_sign(rc.sign);
    arm_chips = sig.code_chips(0.0) + rc.code_error * arm_sign(rc.sign);
    arm_cycles = sig.carrier_cycles(0.0) + rc.phase_error * arm_sign(0);
    arm_code_hz = sig.chip_rate * (1.0 + (carr_hz - sig.offset) / sig.carrier);
    model = new();
    if (!model.arm(slot, rc.band, sig.prn, sig.fdma, arm_chips, arm_cycles, carr_hz, arm_code_hz, sig.rate, 1, 0))
      fail($sformatf("arm of slot %0d refused by the engine model", slot));
    tic_period = longint'(sig.rate / 1000.0);
    tic_offset = $urandom_range(int'(tic_period) - 1);
    model.set_tic(slot, tic_period, tic_offset);
    res = '{default: 0};
    res.phase_clear = -1.0;
    res.power_clear = -1.0;
    res.lost_after = -1.0;
    res.cn0_probe = -1.0;
    res.cn0_settle = -1;

    blocks = longint'(rc.total_ms * 1.0e-3 * sig.rate / BLOCK_LEN);
    window_latches = 20;
    for (longint b = 0; b < blocks; b++) begin
      real t = real'(b * BLOCK_LEN) / sig.rate;

      // MODE SWITCH AT A BIT EDGE
      if (rc.pull_ms > 0 && !switched && t >= rc.pull_ms * 1.0e-3) begin
        ctx_mode_t m = '0;
        bit [31:0] target = model.last_raised(slot) + 3;
        while (target % 20 != 0) target++;
        m.target = target;
        m.align = 1'b1;
        m.ms_in_bit = '0;
        m.int_len = LEN_W'(rc.int_len);
        m.spacing = 4;
        m.wipe = rc.band == BAND_GLO;
        m.profile = rc.int_len >= 20 ? 3 : (rc.int_len >= 10 ? 2 : 1);
        model.take_mode(slot, m);
        switched = 1;
      end

      // SIGNAL LOSS
      if (rc.loss_ms > 0 && loss_time < 0 && t >= rc.loss_ms * 1.0e-3) begin
        loss_time = t;
        sig.cn0 = -300.0;
        res.held = last_word[0] && last_word[1];
      end

      aid_block(sig, slot, b, t);
      sig.block(b, samples);
      dumps.delete();
      model.load(rc.band, b, samples);
      model.run(slot, b, dumps, latches);
      model.next_round();
      foreach (dumps[d]) begin
        send(dumps[d]);
        if (prompt_log)
          $display("prompt %.4f %0d %0d %0d %0d", t, dumps[d].int_len, dumps[d].epoch,
                   $signed(dumps[d].total.p_i), $signed(dumps[d].total.p_q));
      end
      if (dumps.size() > 0) begin
        drain();
        res.dumps += dumps.size();
        read_word(slot, 0, word);
        if (trace) $display("trace %.4f lock %08x dumps %0d lost pulses %0d", t, word, res.dumps, lost_pulses);
        // The pull-in time restarts at every lock loss
        if (lost_pulses != lost_seen) begin
          lost_seen = lost_pulses;
          locked_since = -1.0;
        end
        if (word[0] && word[1] && locked_since < 0) locked_since = t;
        if (loss_time >= 0) begin
          if (!word[0] && res.phase_clear < 0) res.phase_clear = t - loss_time;
          if (!word[1] && res.power_clear < 0) res.power_clear = t - loss_time;
          if (word[2] && res.lost_after < 0) res.lost_after = t - loss_time;
        end
        if (rc.loss_ms > 0 && loss_time < 0) last_word = word;
        // Reading after phase lock at the final length, counted in dumps of that length
        if (rc.probe && res.cn0_probe < 0 && dumps[dumps.size() - 1].int_len == LEN_W'(rc.int_len)
            && (rc.pull_ms == 0 || switched)) begin
          if (probe_count > 0 || word[0]) probe_count += dumps.size();
          if (rc.settle && probe_count > 0 && res.cn0_settle < 0) begin
            logic [31:0] level;
            real error;
            read_word(slot, 1, level);
            error = level[15:0] / 256.0 - rc.cn0;
            probe_row = (error <= CN0_ERROR_DB && error >= -CN0_ERROR_DB) ? probe_row + 1 : 0;
            if (probe_row == 3) res.cn0_settle = int'(probe_count) - 1;
          end
          if (probe_count >= PROBE_DUMPS) begin
            logic [31:0] level;
            read_word(slot, 1, level);
            res.cn0_probe = level[15:0] / 256.0;
          end
        end
        if (rc.cn0_from_ms > 0 && t >= rc.cn0_from_ms * 1.0e-3) begin
          logic [31:0] level;
          read_word(slot, 1, level);
          cn0_sum += level[15:0] / 256.0;
          cn0_n++;
        end
        if (t >= rc.window_ms * 1.0e-3) begin
          if (!in_window) begin
            in_window = 1;
            lost_at_window = lost_pulses;
          end
          res.window_dumps++;
          if (word[0]) res.phase_on++;
          if (word[1]) res.power_on++;
          if (!word[0] || !word[1]) begin
            res.lock_off++;
            if (unlocked_since < 0) unlocked_since = t;
            if (t - unlocked_since > res.unlocked_peak) res.unlocked_peak = t - unlocked_since;
          end else unlocked_since = -1.0;
          last_word = word;
        end
      end

      // LATCHES AGAINST TRUTH
      while (latches.size() > 0) begin
        latch_rec_t l = latches.pop_front();
        real tr = real'(l.sample) / sig.rate;
        real e = real'($signed(l.carr[63:32])) + real'(l.carr[31:0]) / 4294967296.0 - sig.carrier_cycles(tr);
        real chips = real'(l.epoch) * sig.length + l.chip + real'(l.frac) / 4294967296.0;
        if (trace && l.sample % (tic_period * 5) == tic_offset)
          $display("trace %.4f phase %.4f code %.5f chips", tr, e - ref_phase, chips - sig.code_chips(tr));
        if (tr >= rc.window_ms * 1.0e-3) begin
          if (!have_ref) begin
            window_sum += e;
            window_n++;
            if (window_n == window_latches) begin
              ref_phase = $floor(2.0 * window_sum / window_n + 0.5) / 2.0;
              have_ref = 1;
              window_sum = 0.0;
              window_n = 0;
            end
          end else begin
            real offset = e - ref_phase;
            phase.add(offset);
            window_sum += offset;
            window_n++;
            // A slip is counted when a 20 ms mean settles within an eighth cycle of another
            // half-cycle level, so a transient that returns is not counted.
            if (window_n == window_latches) begin
              real mean = window_sum / window_n;
              int level = $rtoi($floor(2.0 * mean + 0.5));
              real apart = mean - level / 2.0;
              if (apart < 0) apart = -apart;
              if (level != window_level && apart < 0.125) begin
                res.slips += (level > window_level) ? level - window_level : window_level - level;
                window_level = level;
              end
              window_sum = 0.0;
              window_n = 0;
            end
          end
        end
        if (tr >= rc.time_from_ms * 1.0e-3 && tr < (rc.time_from_ms + rc.time_ms) * 1.0e-3) begin
          int unsigned ms = l.ms_in_bit;
          longint bits = (longint'(l.epoch) - ms) / 20;
          real ttt;
          if ((longint'(l.epoch) - ms) % 20 != 0)
            fail($sformatf("latch epoch %0d with ms-in-bit %0d is off the bit grid", l.epoch, ms));
          // Coarse term from the bit count, fine term from ms-in-bit and the code phase
          ttt = 20.0e-3 * bits + 1.0e-3 * ms + (l.chip + real'(l.frac) / 4294967296.0) / (sig.length * 1000.0);
          ttime.add((ttt - sig.ttx(tr)) * 1.0e9);
          code.add(chips - sig.code_chips(tr));
        end
      end
    end

    read_word(slot, 1, word);
    res.cn0_end = word[15:0] / 256.0;
    read_word(slot, 5, word);
    res.amb_end = $signed(word[5:0]);
    if (in_window) res.lost += lost_pulses - lost_at_window;
    if (!last_word[0] || !last_word[1]) res.lost++;
    res.phase_peak = phase.peak;
    res.phase_sigma = phase.sigma();
    res.time_mean = ttime.mean();
    res.time_sigma = ttime.sigma();
    res.time_peak = ttime.peak;
    res.time_rms = ttime.rms();
    res.code_sigma = code.sigma();
    res.latency = latency_max;
    res.lock_time = locked_since;
    res.cn0_mean = cn0_n > 0 ? cn0_sum / cn0_n : 0.0;
    if (rc.cn0_from_ms > 0 && cn0_n == 0) fail("no C/N0 reading in the window");
    if (model.late(slot) > 0) fail($sformatf("%0d updates late in the engine", model.late(slot)));
    if (rc.time_ms > 0 && ttime.n == 0) fail("no latch in the transmission-time window");
    if (phase.n == 0) fail("no latch in the slip window");
    $display("run %s seed %0d slot %0d: locked from %.0f ms, C/N0 mean %.1f dB-Hz, dumps %0d slips %0d phase peak %.3f sigma %.4f cyc, lock off %0d (longest %.0f ms), lost %0d, time mean %.2f sigma %.2f peak %.2f ns (%0d latches), C/N0 %.1f dB-Hz, K %0d, latency %0d",
             system_name(rc.band), seed, slot, res.lock_time * 1000.0, res.cn0_mean, res.dumps, res.slips, res.phase_peak, res.phase_sigma,
             res.lock_off, res.unlocked_peak * 1000.0, res.lost, res.time_mean, res.time_sigma, res.time_peak, ttime.n, res.cn0_end,
             res.amb_end, res.latency);
  endtask

  // QUEUE RUN
  // 48 slots at 1 ms, odd slots on one GLONASS signal and even slots on one GPS signal with the
  // same epoch times, so every millisecond brings 48 dumps within two rounds. The dumps of a
  // phase are offered one per cycle from cycle 8 of the next phase, after the engines' write-back.
  task automatic run_queue(input int unsigned total_ms, input int unsigned seed);
    band_signal  gps;
    band_signal  glo;
    iq_t         glo_samples[BLOCK_LEN];
    iq_t         gps_samples[BLOCK_LEN];
    dump_t       pending[$];
    int unsigned due[$];
    longint      rounds;
    int unsigned dumps_total = 0;
    logic [31:0] word;
    int unsigned unlocked = 0;

    void'($urandom(seed));
    reset_unit();
    gps = new(BAND_GPS, 1 + $urandom_range(31), 0);
    glo = new(BAND_GLO, 1, int'($urandom_range(13)) - 7);
    gps.cn0 = 45.0;
    glo.cn0 = 45.0;
    gps.ttx0 = 0.7 + $urandom_range(999) * 1.0e-6;
    glo.ttx0 = gps.ttx0;
    gps.random_data(total_ms / 20 + 20);
    glo.random_data(total_ms / 20 + 20);
    model = new();
    for (int s = 0; s < NUM_SLOT; s++) begin
      band_signal sig = (s % 2) ? glo : gps;
      if (!model.arm(s, sig.band, sig.prn, sig.fdma, sig.code_chips(0.0), sig.carrier_cycles(0.0), sig.carrier_hz(0.0),
                     sig.code_hz(0.0), sig.rate, 1, 0))
        fail($sformatf("arm of slot %0d refused by the engine model", s));
    end

    rounds = longint'(total_ms * 1.0e-3 * glo.rate / BLOCK_LEN);
    for (longint r = 0; r < rounds; r++) begin
      bit gps_new = r % 2 == 1;
      glo.block(r, glo_samples);
      model.load(BAND_GLO, r, glo_samples);
      if (gps_new) begin
        gps.block(r / 2, gps_samples);
        model.load(BAND_GPS, r / 2, gps_samples);
      end
      for (int p = 0; p < NUM_PHASE; p++) begin
        for (int e = 0; e < NUM_ENGINE; e++) begin
          int s = p * NUM_ENGINE + e;
          dump_t out[$];
          latch_rec_t none[$];
          if (s % 2) model.run(s, r, out, none);
          else if (gps_new) model.run(s, r / 2, out, none);
          foreach (out[d]) begin
            pending.push_back(out[d]);
            due.push_back(PHASE_CYCLES * (p + 1) + 8 + e);
          end
        end
      end
      model.next_round();

      // ROUND ON THE BUS
      if (pending.size() > 0 || outstanding > 0 || commit.valid || rsp_wait >= 0) begin
        int unsigned carry = 0;
        for (int c = 0; c < int'(ROUND_CYCLES); c++) begin
          if (pending.size() > 0 && due[0] <= c) begin
            dump = pending.pop_front();
            void'(due.pop_front());
            dump_take = 1'b1;
            dumps_total++;
          end else begin
            dump = '0;
            dump_take = 1'b0;
          end
          @(negedge clk);
        end
        dump = '0;
        dump_take = 1'b0;
        // Dumps of phase 3 leave in the next round
        foreach (due[i]) due[i] = (due[i] >= ROUND_CYCLES) ? due[i] - ROUND_CYCLES : 0;
      end
    end
    while (pending.size() > 0) begin
      send(pending.pop_front());
      dumps_total++;
    end
    drain();

    for (int s = 0; s < NUM_SLOT; s++) begin
      read_word(s, 0, word);
      if (!word[0]) unlocked++;
    end
    $display("queue seed %0d: %0d dumps over %0d ms, %0d commits, peak %0d, latency max %0d, service max %0d cycles, overflow %0d, slots without phase lock at the end %0d",
             seed, dumps_total, total_ms, commits_seen, queue_peak, latency_max, service_max, drops, unlocked);
    $display("FIGURE loop cycles per dump (commit after its dump or the previous response, worst case): %0d, target at most %0d, 48 slots at 1 ms over %0d ms",
             service_max, BUDGET, total_ms);
    $display("FIGURE loop dump_take to commit valid: %0d cycles from an idle unit, %0d at most behind the burst, 48 slots at 1 ms over %0d ms",
             latency_min, latency_max, total_ms);
    $display("FIGURE loop queue peak depth (dumps taken and not yet answered by a commit): %0d, limit %0d (no overflow), 48 slots at 1 ms over %0d ms",
             queue_peak, QUEUE_LIMIT, total_ms);
    if (service_max > BUDGET) fail($sformatf("cycles per dump %0d above the budget of %0d (loop specification, Queue)", service_max, BUDGET));
    if (queue_peak > QUEUE_LIMIT) fail($sformatf("queue peak %0d above %0d (loop specification, Queue)", queue_peak, QUEUE_LIMIT));
    if (drops > 0) fail($sformatf("%0d dumps dropped by the queue within the budget (loop specification, Queue)", drops));
    if (commits_seen != dumps_total) fail($sformatf("%0d commits for %0d dumps", commits_seen, dumps_total));
    if (unlocked > 0) fail($sformatf("%0d of 48 slots at 45 dB-Hz without phase lock after %0d ms", unlocked, total_ms));
  endtask

  // CAMPAIGNS
  function automatic run_cfg_t base_cfg(band_e band);
    run_cfg_t rc;
    rc.band = band;
    rc.noise = 1;
    rc.cn0 = 45.0;
    rc.accel = 0.0;
    rc.step_ms = 1_000_000;
    rc.pull_ms = 100;
    rc.total_ms = 500;
    rc.window_ms = 300;
    rc.time_from_ms = 0;
    rc.time_ms = 0;
    rc.code_error = 0.0;
    rc.freq_error = 0.0;
    rc.phase_error = 0.0;
    rc.sign = 0;
    rc.fdma = -99;
    rc.cn0_from_ms = 0;
    rc.int_len = 5;
    rc.loss_ms = 0;
    rc.probe = 0;
    rc.settle = 0;
    return rc;
  endfunction

  function automatic bit want(string name);
    return only == "" || only == name;
  endfunction

  // The pull-in and C/N0 campaigns run in the full length or alone, which keeps the short run of
  // the test list within its time.
  function automatic bit want_long(string name);
    return only == name || (full && only == "");
  endfunction

  `include "loop_closed/loop_aided.svh"

  initial begin
    run_cfg_t    rc;
    run_result_t res;
    int unsigned seeds;
    string       note;

    dump = '0;
    dump_take = 1'b0;
    clone = '0;
    reg_req = '0;
    cfg = profiles();
    rst_n = 1'b0;
    if (!$value$plusargs("SEED=%d", seed0)) seed0 = 1;
    full = $test$plusargs("FULL");
    trace = $test$plusargs("TRACE");
    prompt_log = $test$plusargs("PROMPTS");
    if (!$value$plusargs("SYSTEM=%d", system_only)) system_only = -1;
    if (!$value$plusargs("SEEDS=%d", seeds_given)) seeds_given = 0;
    if (!$value$plusargs("LEN=%d", length_only)) length_only = 0;
    if (!$value$plusargs("ONLY=%s", only)) only = "";

    // NOISELESS TRANSMISSION TIME
    if (want("noiseless")) begin
      for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
        real peak;
        peak = 0.0;
        seeds = seeds_given > 0 ? seeds_given : (full ? 4 : 1);
        for (int n = 0; n < seeds; n++) begin
          rc = base_cfg(band_e'(sys));
          // The first full run starts 0.05 chip off and lasts 30 s, because the DLL integrator
          // settles with a time constant of about 4.5 s in the dynamic profile.
          rc.noise = 0;
          rc.pull_ms = 300;
          rc.total_ms = (full && n == 0) ? 30000 : (full ? 4000 : 2000);
          rc.window_ms = 500;
          rc.time_from_ms = rc.total_ms - 200;
          rc.time_ms = 200;
          rc.code_error = (full && n == 0) ? 0.05 : 0.0;
          rc.freq_error = 5.0;
          rc.phase_error = 0.05;
          run_track(rc, seed0 * 1000 + 100 + n, res);
          if (res.time_peak > peak) peak = res.time_peak;
          if (res.slips > 0) fail($sformatf("%s noiseless run slipped %0d half cycles", system_name(rc.band), res.slips));
        end
        note = full ? "30 s from 0.05 chip off, and 4 s armed from truth" : "2 s armed from truth";
        $display("FIGURE transmission time noiseless %s: peak error %.3f ns, target at most 2 ns, %0d runs, each measured over its last 200 ms (runs of %s)",
                 system_name(band_e'(sys)), peak, seeds, note);
        if (peak > 2.0) fail($sformatf("%s noiseless transmission time off by %.3f ns (target 2 ns)", system_name(band_e'(sys)), peak));
      end
    end

    // 45 DB-HZ TRANSMISSION TIME
    if (want("sigma")) begin
      for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
        real worst;
        real bias;
        real pooled;
        worst = 0.0;
        bias = 0.0;
        pooled = 0.0;
        seeds = seeds_given > 0 ? seeds_given : (full ? 10 : 1);
        for (int n = 0; n < seeds; n++) begin
          rc = base_cfg(band_e'(sys));
          rc.cn0 = 45.0;
          rc.pull_ms = 100;
          rc.total_ms = 500;
          rc.window_ms = 200;
          rc.time_from_ms = 300;
          rc.time_ms = 200;
          rc.freq_error = 5.0;
          rc.phase_error = 0.05;
          run_track(rc, seed0 * 1000 + 200 + n, res);
          if (res.time_sigma > worst) worst = res.time_sigma;
          pooled += res.time_rms * res.time_rms;
          if ((res.time_mean < 0 ? -res.time_mean : res.time_mean) > bias) bias = res.time_mean < 0 ? -res.time_mean : res.time_mean;
        end
        $display("FIGURE transmission time at 45 dB-Hz %s: standard deviation %.2f ns (worst of %0d runs), target at most 10 ns; largest mean %.2f ns, error about the truth %.2f ns rms over all runs, 200 ms windows from 300 ms of %0d ms runs",
                 system_name(band_e'(sys)), worst, seeds, bias, $sqrt(pooled / seeds), rc.total_ms);
        if (worst > 10.0) fail($sformatf("%s transmission time deviation %.2f ns at 45 dB-Hz (target 10 ns)", system_name(band_e'(sys)), worst));
      end
    end

    // 10 G STEP AT 35 DB-HZ
    if (want("step")) begin
      for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
        int unsigned slips;
        int unsigned lost;
        int unsigned off;
        int unsigned bad;
        real peak;
        real unlocked;
        slips = 0;
        lost = 0;
        off = 0;
        bad = 0;
        peak = 0.0;
        unlocked = 0.0;
        seeds = seeds_given > 0 ? seeds_given : (full ? 25 : 1);
        for (int n = 0; n < seeds; n++) begin
          rc = base_cfg(band_e'(sys));
          rc.cn0 = 35.0;
          rc.accel = 10.0 * GRAVITY;
          rc.pull_ms = 200;
          rc.step_ms = full ? 800 : 500;
          rc.total_ms = full ? 2000 : 1000;
          rc.window_ms = 400;
          rc.code_error = 0.1;
          rc.freq_error = 20.0;
          rc.phase_error = 0.2;
          run_track(rc, seed0 * 1000 + 300 + n, res);
          slips += res.slips;
          lost += res.lost;
          off += res.lock_off;
          if (res.slips > 0 || res.lost > 0) bad++;
          if (res.phase_peak > peak) peak = res.phase_peak;
          if (res.unlocked_peak > unlocked) unlocked = res.unlocked_peak;
        end
        $display("FIGURE 10 g step at 35 dB-Hz %s: %0d half-cycle slips and %0d lock losses over %0d seeds (%0d runs with either), target none; largest phase excursion %.3f cycle, longest stretch without lock %.0f ms against a loss time of %0d ms, runs of %0d ms with the step at %0d ms",
                 system_name(band_e'(sys)), slips, lost, seeds, bad, peak, unlocked * 1000.0, DYNAMIC_LOSS_MS, rc.total_ms, rc.step_ms);
        if (slips > 0 || lost > 0)
          fail($sformatf("%s 10 g step at 35 dB-Hz: %0d slips, %0d lock losses in %0d of %0d runs", system_name(band_e'(sys)), slips, lost, bad, seeds));
      end
    end

    // NOISE-ONLY SLIPS PER PROFILE
    if (want("slip")) begin
      for (int prof = 0; prof < 2; prof++) begin
        for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
          int unsigned slips;
          int unsigned lost;
          int unsigned ms;
          slips = 0;
          lost = 0;
          ms = 0;
          seeds = seeds_given > 0 ? seeds_given : (full ? 5 : 1);
          for (int n = 0; n < seeds; n++) begin
            rc = base_cfg(band_e'(sys));
            rc.cn0 = 35.0;
            rc.pull_ms = prof == 0 ? 0 : 200;
            rc.total_ms = full ? 4000 : 1000;
            rc.window_ms = 400;
            rc.phase_error = 0.05;
            rc.freq_error = 5.0;
            run_track(rc, seed0 * 1000 + 400 + 10 * prof + n, res);
            slips += res.slips;
            lost += res.lost;
            ms += rc.total_ms - rc.window_ms - 20;
          end
          note = (prof == 0) ? "no target for the pull-in profile" : "target none";
          $display("FIGURE noise-only slips at 35 dB-Hz, profile %0d %s: %0d half-cycle slips and %0d lock losses in %.1f s of tracking (%0d runs), %s",
                   prof, system_name(band_e'(sys)), slips, lost, ms / 1000.0, seeds, note);
          if (prof == 1 && (slips > 0 || lost > 0))
            fail($sformatf("%s dynamic profile slipped %0d half cycles and lost lock %0d times at 35 dB-Hz without dynamics", system_name(band_e'(sys)), slips, lost));
        end
      end
    end

    // PULL-IN FROM A SEARCH RESULT
    // Half a search bin and more (250 and 300 Hz) and half a chip off, either sign, at 35 dB-Hz on
    // the pull-in profile, for GPS, GLONASS and the GLONASS channel k = -7 at the band edge. Every
    // run must hold phase and power lock from the stated pull-in time to the end, and slip no half
    // cycle after it.
    if (want_long("pullin")) begin
      for (int kind = 0; kind < 3; kind++) if (system_only < 0 || (kind == 0) == (system_only == 0)) begin
        int unsigned slips;
        int unsigned lost;
        int unsigned late;
        real slowest;
        string name;
        slips = 0;
        lost = 0;
        late = 0;
        slowest = 0.0;
        name = kind == 0 ? "GPS" : (kind == 1 ? "GLONASS" : "GLONASS k = -7");
        seeds = seeds_given > 0 ? seeds_given : (full ? 8 : 2);
        for (int n = 0; n < seeds; n++) begin
          rc = base_cfg(kind == 0 ? BAND_GPS : BAND_GLO);
          rc.cn0 = 35.0;
          rc.pull_ms = 0;
          rc.total_ms = full ? PULL_IN_MS + 800 : PULL_IN_MS + 300;
          rc.window_ms = PULL_IN_MS;
          rc.freq_error = (n % 4 < 2) ? 250.0 : 300.0;
          rc.code_error = 0.5;
          rc.phase_error = 0.25;
          rc.sign = (n % 2) ? -1 : 1;
          rc.fdma = kind == 2 ? -7 : -99;
          run_track(rc, seed0 * 1000 + 500 + 10 * kind + n, res);
          slips += res.slips;
          lost += res.lost;
          if (res.lock_time < 0 || res.lock_time * 1000.0 > PULL_IN_MS) late++;
          if (res.lock_time < 0) slowest = 1.0e9;
          else if (res.lock_time > slowest) slowest = res.lock_time;
        end
        $display("FIGURE pull-in at 35 dB-Hz %s: %0d of %0d runs from 250 or 300 Hz and 0.5 chip off, either sign, locked after %.0f ms at the latest (stated pull-in time %0d ms); then %0d half-cycle slips and %0d lock losses to %0d ms",
                 name, seeds - late, seeds, slowest >= 1.0e9 ? -1.0 : slowest * 1000.0, PULL_IN_MS, slips, lost, rc.total_ms);
        if (late > 0) fail($sformatf("%s pull-in: %0d of %0d runs not locked from %0d ms on", name, late, seeds, PULL_IN_MS));
        if (slips > 0 || lost > 0) fail($sformatf("%s pull-in: %0d slips and %0d lock losses after lock", name, slips, lost));
      end
    end

    // C/N0 AGAINST TRUTH
    // Armed from the truth, the slot tracks in the pull-in profile at 1 ms or switches at 100 ms
    // to 5, 10 or 20 ms. The readings from the 41st dump at the length on, and not before 600 ms,
    // are averaged and set against the truth. Run alone without the full length, it takes 1 and
    // 20 ms at 30 and 45 dB-Hz.
    if (want_long("cn0")) begin
      automatic int lengths[4] = '{1, 5, 10, 20};
      for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
        for (int li = 0; li < 4; li++) if (full || li == 0 || li == 3) begin
          string row;
          real worst;
          row = "";
          worst = 0.0;
          for (int level = 25; level <= 50; level += 5) if (full || level == 30 || level == 45) begin
            rc = base_cfg(band_e'(sys));
            rc.cn0 = real'(level);
            rc.pull_ms = lengths[li] == 1 ? 0 : 100;
            rc.int_len = lengths[li];
            // From the 41st dump at the length on, and over 60 dumps at 10 and 20 ms, because the
            // averages keep the switch's transient for a few tens of dumps.
            rc.cn0_from_ms = 100 + 41 * lengths[li] > 600 ? 100 + 41 * lengths[li] : 600;
            rc.total_ms = rc.cn0_from_ms + (lengths[li] >= 10 ? 60 * lengths[li] : 600);
            rc.window_ms = rc.total_ms - 200;
            rc.freq_error = 0.0;
            rc.phase_error = 0.02;
            run_track(rc, seed0 * 1000 + 600 + 10 * li + level, res);
            row = {row, $sformatf(" %0d:%.1f", level, res.cn0_mean)};
            if ((res.cn0_mean - level > worst) || (level - res.cn0_mean > worst))
              worst = res.cn0_mean > level ? res.cn0_mean - level : level - res.cn0_mean;
          end
          $display("FIGURE C/N0 estimate against truth %s %0d ms, closed loop (truth:mean reading in dB-Hz):%s; largest error %.1f dB, stated 2 dB",
                   system_name(band_e'(sys)), lengths[li], row, worst);
          if (worst > CN0_ERROR_DB) fail($sformatf("%s %0d ms C/N0 off the truth by %.1f dB", system_name(band_e'(sys)), lengths[li], worst));
        end
      end
    end

    // LOSS OF THE SIGNAL
    // The signal goes at 600 ms, after the switch to the length and the restart of the averages,
    // from each C/N0 held before. Both flags must clear within 100 ms and two dumps of the loss,
    // and the lost flag must be set within the profile's LOSS_TIME and that.
    if (want_long("loss")) begin
      automatic int lengths[4] = '{1, 5, 10, 20};
      for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
        for (int li = 0; li < 4; li++) if (length_only == 0 || lengths[li] == length_only) begin
          string row;
          real bound;
          real lost_bound;
          real worst_phase;
          real worst_power;
          real worst_lost;
          int unsigned late;
          int unsigned held;
          int unsigned runs;
          row = "";
          worst_phase = 0.0;
          worst_power = 0.0;
          worst_lost = 0.0;
          late = 0;
          held = 0;
          runs = 0;
          bound = (LOSS_DETECT_MS + 2 * lengths[li]) * 1.0e-3;
          lost_bound = ((lengths[li] == 1 ? PULL_IN_LOSS_MS : DYNAMIC_LOSS_MS) + LOSS_DETECT_MS
                        + 2 * lengths[li]) * 1.0e-3;
          seeds = seeds_given > 0 ? seeds_given : (full ? 2 : 1);
          for (int level = 25; level <= 50; level += 5) if (full || level == 30 || level == 50) begin
            for (int n = 0; n < seeds; n++) begin
              rc = base_cfg(band_e'(sys));
              rc.cn0 = real'(level);
              rc.pull_ms = lengths[li] == 1 ? 0 : 100;
              rc.int_len = lengths[li];
              rc.loss_ms = 600;
              rc.total_ms = rc.loss_ms + int'(lost_bound * 1000.0) + 100;
              rc.window_ms = 400;
              rc.freq_error = 0.0;
              rc.phase_error = 0.02;
              run_track(rc, seed0 * 1000 + 700 + 100 * li + level + 10 * n, res);
              runs++;
              if (res.held) held++;
              if (res.phase_clear < 0 || res.phase_clear > bound || res.power_clear < 0
                  || res.power_clear > bound || res.lost_after < 0 || res.lost_after > lost_bound) begin
                late++;
                fail($sformatf("%s %0d ms loss from %0d dB-Hz: phase lock clear after %.0f ms, power lock after %.0f ms, lost after %.0f ms (bounds %.0f and %.0f ms)",
                               system_name(band_e'(sys)), lengths[li], level, res.phase_clear * 1000.0,
                               res.power_clear * 1000.0, res.lost_after * 1000.0, bound * 1000.0, lost_bound * 1000.0));
              end
              if (res.phase_clear > worst_phase) worst_phase = res.phase_clear;
              if (res.power_clear > worst_power) worst_power = res.power_clear;
              if (res.lost_after > worst_lost) worst_lost = res.lost_after;
              row = {row, $sformatf(" %0d:%.0f/%.0f/%.0f", level, res.phase_clear * 1000.0, res.power_clear * 1000.0,
                                    res.lost_after * 1000.0)};
            end
          end
          $display("FIGURE loss of the signal %s %0d ms (C/N0 before: phase lock clear / power lock clear / lost, ms after the loss):%s; slowest %.0f / %.0f / %.0f ms, target %.0f ms for both flags and %.0f ms for lost; %0d of %0d runs locked before the loss, %0d late",
                   system_name(band_e'(sys)), lengths[li], row, worst_phase * 1000.0, worst_power * 1000.0,
                   worst_lost * 1000.0, bound * 1000.0, lost_bound * 1000.0, held, runs, late);
        end
      end
    end

    // NOISE ALONE
    // No signal at all, at each length, readings from 600 ms on.
    if (want_long("noise")) begin
      automatic int lengths[4] = '{1, 5, 10, 20};
      for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
        for (int li = 0; li < 4; li++) if (length_only == 0 || lengths[li] == length_only) begin
          rc = base_cfg(band_e'(sys));
          rc.cn0 = -300.0;
          rc.pull_ms = lengths[li] == 1 ? 0 : 100;
          rc.int_len = lengths[li];
          rc.total_ms = lengths[li] >= 10 ? 3000 : 1200;
          rc.window_ms = 600;
          rc.cn0_from_ms = 600;
          run_track(rc, seed0 * 1000 + 800 + li, res);
          $display("FIGURE noise alone %s %0d ms: mean C/N0 reading %.1f dB-Hz, target under the lock threshold of %.0f dB-Hz; power lock on %.1f %% and phase and power lock on %.1f %% of %0d dumps from 600 ms",
                   system_name(band_e'(sys)), lengths[li], res.cn0_mean, LOCK_THRESHOLD_DB,
                   100.0 * res.power_on / res.window_dumps, 100.0 * (res.window_dumps - res.lock_off) / res.window_dumps,
                   res.window_dumps);
          if (res.cn0_mean >= LOCK_THRESHOLD_DB)
            fail($sformatf("%s %0d ms noise alone reads %.1f dB-Hz on average, at or above the lock threshold",
                           system_name(band_e'(sys)), lengths[li], res.cn0_mean));
        end
      end
    end

    // PHASE-LOCK SHARE AT 35 DB-HZ
    if (want_long("share")) begin
      automatic int lengths[4] = '{1, 5, 10, 20};
      for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
        for (int li = 0; li < 4; li++) if (length_only == 0 || lengths[li] == length_only) begin
          int unsigned on;
          int unsigned total;
          on = 0;
          total = 0;
          seeds = seeds_given > 0 ? seeds_given : (full ? 3 : 1);
          for (int n = 0; n < seeds; n++) begin
            rc = base_cfg(band_e'(sys));
            rc.cn0 = 35.0;
            rc.pull_ms = lengths[li] == 1 ? 0 : 100;
            rc.int_len = lengths[li];
            rc.total_ms = lengths[li] >= 10 ? 4000 : 1600;
            rc.window_ms = 600;
            rc.freq_error = 0.0;
            rc.phase_error = 0.02;
            run_track(rc, seed0 * 1000 + 900 + 10 * li + n, res);
            on += res.phase_on;
            total += res.window_dumps;
          end
          $display("FIGURE phase-lock share at 35 dB-Hz %s %0d ms: %.1f %% of %0d dumps from 600 ms (%0d runs), target at least %.0f %%",
                   system_name(band_e'(sys)), lengths[li], 100.0 * on / total, total, seeds, 100.0 * PHASE_SHARE);
          if (on < PHASE_SHARE * total)
            fail($sformatf("%s %0d ms phase lock on %0d of %0d dumps at 35 dB-Hz", system_name(band_e'(sys)),
                           lengths[li], on, total));
        end
      end
    end

    // READING AFTER PHASE LOCK
    // The reading PROBE_DUMPS dumps after the first phase lock at the final length, which for 5 ms
    // and more follows the restart of the averages at the length change.
    if (want_long("probe")) begin
      automatic int lengths[4] = '{1, 5, 10, 20};
      for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
        for (int li = 0; li < 4; li++) if (length_only == 0 || lengths[li] == length_only) begin
          string row;
          real worst;
          row = "";
          worst = 0.0;
          for (int level = 35; level <= 45; level += 10) begin
            real sum;
            real single;
            sum = 0.0;
            single = 0.0;
            seeds = seeds_given > 0 ? seeds_given : (full ? 4 : 1);
            for (int n = 0; n < seeds; n++) begin
              rc = base_cfg(band_e'(sys));
              rc.cn0 = real'(level);
              rc.pull_ms = lengths[li] == 1 ? 0 : 100;
              rc.int_len = lengths[li];
              rc.probe = 1;
              rc.total_ms = 100 + (PROBE_DUMPS + 25) * lengths[li] + 300;
              rc.window_ms = rc.total_ms - 50;
              rc.freq_error = 0.0;
              rc.phase_error = 0.02;
              run_track(rc, seed0 * 1000 + 950 + 10 * li + level + n, res);
              if (res.cn0_probe < 0) fail($sformatf("%s %0d ms at %0d dB-Hz: no reading %0d dumps after phase lock",
                                                    system_name(band_e'(sys)), lengths[li], level, PROBE_DUMPS));
              sum += res.cn0_probe;
              if ((res.cn0_probe - level > single) || (level - res.cn0_probe > single))
                single = res.cn0_probe > level ? res.cn0_probe - level : level - res.cn0_probe;
            end
            sum /= seeds;
            row = {row, $sformatf(" %0d:%.1f (single readings within %.1f dB)", level, sum, single)};
            if ((sum - level > worst) || (level - sum > worst)) worst = sum > level ? sum - level : level - sum;
          end
          $display("FIGURE C/N0 reading %0d dumps after phase lock %s %0d ms, mean of %0d runs (truth:reading in dB-Hz):%s; largest error of the mean %.1f dB, target 2 dB",
                   PROBE_DUMPS, system_name(band_e'(sys)), lengths[li], seeds, row, worst);
          if (worst > CN0_ERROR_DB)
            fail($sformatf("%s %0d ms reading %0d dumps after phase lock off the truth by %.1f dB", system_name(band_e'(sys)),
                           lengths[li], PROBE_DUMPS, worst));
        end
      end
    end

    // READING AFTER A LENGTH CHANGE
    // The C/N0-at-lock case of the top level on the bench: at 45 dB-Hz the slot tracks at 1 ms on
    // the pull-in profile and moves on the first bit edge 40 ms after the arm to 5 ms on the dynamic
    // profile. The single reading PROBE_DUMPS dumps after phase lock at 5 ms and the first run of
    // three readings within 2 dB are taken per run, as the top-level test takes them.
    if (want_long("change")) begin
      for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
        real sum;
        real single;
        int unsigned late;
        int unsigned outside;
        int slowest;
        sum = 0.0;
        single = 0.0;
        late = 0;
        outside = 0;
        slowest = 0;
        seeds = seeds_given > 0 ? seeds_given : 20;
        for (int n = 0; n < seeds; n++) begin
          real error;
          rc = base_cfg(band_e'(sys));
          rc.cn0 = 45.0;
          rc.pull_ms = 36;
          rc.int_len = 5;
          rc.probe = 1;
          rc.settle = 1;
          rc.total_ms = rc.pull_ms + 40 + (PROBE_DUMPS + 20) * rc.int_len;
          rc.window_ms = rc.total_ms - 50;
          rc.freq_error = 0.0;
          rc.phase_error = 0.02;
          run_track(rc, seed0 * 1000 + 980 + n, res);
          if (res.cn0_probe < 0) fail($sformatf("%s length change run %0d: no reading %0d dumps after phase lock",
                                                system_name(band_e'(sys)), n, PROBE_DUMPS));
          error = res.cn0_probe - rc.cn0;
          sum += res.cn0_probe;
          if (error > single || -error > single) single = error < 0 ? -error : error;
          if (error > CN0_ERROR_DB || error < -CN0_ERROR_DB) outside++;
          if (res.cn0_settle < 0 || res.cn0_settle > PROBE_DUMPS) late++;
          else if (res.cn0_settle > slowest) slowest = res.cn0_settle;
        end
        $display("FIGURE C/N0 after the length change from 1 ms to 5 ms at 45 dB-Hz %s: mean reading %.1f dB-Hz %0d dumps after phase lock over %0d runs, single readings within %.1f dB, %0d outside 2 dB; three readings in a row within 2 dB by %0d dumps after phase lock in %0d runs, not by %0d dumps in %0d runs",
                 system_name(band_e'(sys)), sum / seeds, PROBE_DUMPS, seeds, single, outside, slowest,
                 seeds - late, PROBE_DUMPS, late);
        if (sum / seeds - 45.0 > CN0_ERROR_DB || 45.0 - sum / seeds > CN0_ERROR_DB)
          fail($sformatf("%s mean reading after the length change %.1f dB-Hz", system_name(band_e'(sys)), sum / seeds));
      end
    end

    // AIDED 10 G STEP AT 30 DB-HZ
    if (want("aided")) run_aided();

    // QUEUE AND CYCLES PER DUMP
    if (want("queue")) run_queue(full ? 100 : 20, seed0);

    if (errors == 0) $display("TEST PASSED: unit_loop_closed");
    else $fatal(1, "unit_loop_closed failed with %0d errors", errors);
    $finish;
  end

endmodule
