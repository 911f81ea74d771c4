// Unit testbench of the correlator engine against the reference model.
`timescale 1ns / 1ps

module tb;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import corr_tb_pkg::*;

  localparam int unsigned ENGINE = 0;
  localparam int unsigned CGEN_LATENCY = 4;
  localparam longint unsigned FIRST_GLO_BLOCK = 64'd196578;  // 16-bit block index wraps soon

  logic                       clk;
  logic                       rst_n;

  sched_time_t                time_s;
  ring_bus_t   [NUM_RING-1:0] bus;
  logic        [  TIME_W-1:0] sample_count;
  ctx_load_t                  load;
  ctx_store_t                 store;
  cgen_req_t                  cgen_req;
  logic                       cgen_gnt;
  cgen_rsp_t                  cgen_rsp;
  tic_t                       tic;
  dump_t                      dump;
  logic                       dump_ready;
  latch_t                     latch;
  logic                       latch_ready;

  lmk_corr #(
      .ENGINE(ENGINE)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .time_i        (time_s),
      .bus_i         (bus),
      .sample_count_i(sample_count),
      .load_i        (load),
      .store_o       (store),
      .cgen_req_o    (cgen_req),
      .cgen_gnt_i    (cgen_gnt),
      .cgen_rsp_i    (cgen_rsp),
      .tic_i         (tic),
      .dump_o        (dump),
      .dump_ready_i  (dump_ready),
      .latch_o       (latch),
      .latch_ready_i (latch_ready)
  );

  initial clk = 1'b0;
  always #6.25 clk = !clk;

  // SLOT TABLE OF THE BEHAVIOURAL SCHEDULER
  ctx_t                   ctx            [NUM_PHASE];
  slot_state_e            state          [NUM_PHASE];
  logic            [ 3:0] generation     [NUM_PHASE];
  bit                     rate_req       [NUM_PHASE];
  bit                     mode_req       [NUM_PHASE];
  bit                     disable_req    [NUM_PHASE];
  bit                     fault_report   [NUM_PHASE];
  ctx_load_t              pending_load   [NUM_PHASE];

  corr_model              model;
  ctx_store_t             exp_store      [        $];
  dump_t                  exp_dump       [        $];
  latch_t                 exp_latch      [        $];
  int                     errors;
  int                     n_store;
  int                     n_dump;
  int                     n_status;
  int                     n_latch;
  int                     n_short;
  int                     n_partial;
  int                     n_skip;
  int                     n_late;
  int                     n_applied;
  int                     n_behind;
  int                     n_pending;
  longint                 round_index;
  longint unsigned        gcyc;
  int                     gap_rounds;
  int                     gap_left;
  bit              [15:0] round_block    [        2];
  longint unsigned        round_full     [        2];
  int                     cgen_wait;
  int                     cgen_countdown;
  cgen_rsp_t              cgen_next;
  int                     dump_ready_pct;
  int                     max_rounds;

  function automatic longint unsigned count_at(longint unsigned cyc);
    return 128 * (FIRST_GLO_BLOCK + 1) + cyc / 2;
  endfunction

  // Samples of ring r, block b: fixed per block so that replays match
  iq_t sample_mem[longint unsigned][64];

  function automatic void get_samples(int ring, bit [15:0] block, output iq_t s[64]);
    longint unsigned key = (longint'(ring) << 16) | block;
    if (!sample_mem.exists(key)) begin
      iq_t fresh[64];
      for (int n = 0; n < 64; n++) begin
        fresh[n].i = 4'($urandom);
        fresh[n].q = 4'($urandom);
      end
      sample_mem[key] = fresh;
    end
    s = sample_mem[key];
  endfunction

  function automatic int code_length(band_e band);
    return (band == BAND_GLO) ? GLO_CODE_LEN : GPS_CODE_LEN;
  endfunction

  function automatic bit [31:0] chip_rate(real chips);
    return 32'($rtoi(chips * 4294967296.0));
  endfunction

  function automatic bit [31:0] cycle_rate(real cycles);
    longint v = longint'($rtoi(cycles * 4294967296.0));
    return 32'(v);
  endfunction

  // ARMING
  // The first epoch after start falls on sample first_epoch (counted from the start block's first
  // sample), with the code fraction at that sample equal to delta.
  task automatic arm(int p, band_e band, int prn, int antenna, real code_rate_chips,
                     real carr_rate_cycles, int first_epoch, real delta_chips, int int_len,
                     int partial, int spacing, bit wipe, int ms_in_bit, int start_ahead);
    ctx_t c = '0;
    longint unsigned newest;
    longint rate;
    longint x0;
    int len = code_length(band);
    newest = (band == BAND_GLO) ? (count_at(gcyc) >> 7) - 1 : (count_at(gcyc) >> 8) - 1;
    rate = longint'(chip_rate(code_rate_chips));
    x0 = longint'(len) * 64'h1_0000_0000 - longint'(first_epoch) * rate +
        longint'($rtoi(delta_chips * 4294967296.0));
    c.param.band = band;
    c.param.antenna = 2'(antenna);
    c.param.prn = 6'(prn);
    c.param.start_block = 16'(newest + start_ahead);
    // Settings that the engine only copies into the dumps
    c.param.rate_hw = 1'($urandom);
    c.param.mode_hw = 1'($urandom);
    c.param.fdma = 4'($urandom);
    c.carr.cycles = 32'($urandom);
    c.carr.frac = $urandom;
    c.rates.carr_rate = cycle_rate(carr_rate_cycles);
    c.rates.code_rate = 32'(rate);
    c.code.epoch = 32'(1000 + p);
    c.code.frac = 32'(x0);
    c.ctrl.chip = 10'(x0 >>> 32);
    c.ctrl.ms_in_bit = 5'(ms_in_bit);
    c.ctrl.int_len = 5'(int_len);
    c.ctrl.partial = 5'(partial);
    c.ctrl.spacing = 3'(spacing);
    c.ctrl.wipe = wipe;
    c.ctrl.profile = 3'(p);
    // Fields the engine ignores at start hold noise
    c.ctrl.dump_cnt = 5'($urandom);
    c.ctrl.part_cnt = 5'($urandom);
    c.ctrl.started = 1'($urandom);
    c.ctrl.invalid = 1'($urandom);
    c.ctrl.behind = 1'($urandom);
    c.ctrl.rate_applied = 1'($urandom);
    c.ctrl.mode_applied = 1'($urandom);
    c.ctrl.next_block = 16'($urandom);
    ctx[p] = c;
    state[p] = SLOT_ARMED;
    generation[p] = generation[p] + 1'b1;
    rate_req[p] = 0;
    mode_req[p] = 0;
    $display("[%0t] arm slot %0d band %0d start %0d chip %0d", $time, NUM_ENGINE * p + ENGINE,
             band, c.param.start_block, c.ctrl.chip);
  endtask

  task automatic commit_rate(int p, longint target, real code_rate_chips, real carr_rate_cycles,
                             int code_step, int carr_step);
    ctx[p].rate_a.code_rate = chip_rate(code_rate_chips);
    ctx[p].rate_a.carr_rate = cycle_rate(carr_rate_cycles);
    ctx[p].rate_b.target = 32'(target);
    ctx[p].rate_b.code_step = 16'(code_step);
    ctx[p].rate_b.carr_step = 16'(carr_step);
    rate_req[p] = !rate_req[p];
  endtask

  task automatic commit_mode(int p, longint target, int int_len, int partial, int spacing, bit wipe,
                             bit align, int ms_in_bit);
    ctx[p].mode.target = 32'(target);
    ctx[p].mode.int_len = 5'(int_len);
    ctx[p].mode.partial = 5'(partial);
    ctx[p].mode.spacing = 3'(spacing);
    ctx[p].mode.wipe = wipe;
    ctx[p].mode.align = align;
    ctx[p].mode.ms_in_bit = 5'(ms_in_bit);
    ctx[p].mode.profile = 3'(7 - p);
    mode_req[p] = !mode_req[p];
  endtask

  function automatic longint last_raised(int p);
    return longint'(ctx[p].code.epoch) + ctx[p].ctrl.behind;
  endfunction

  // Input sample of the k-th epoch (k >= 1) after start for a slot armed by arm() with no update
  function automatic longint unsigned epoch_time(int p, int first_epoch, real delta_chips, int k);
    longint unsigned start_full;
    longint unsigned n;
    longint rate = longint'(ctx[p].rates.code_rate);
    longint delta = longint'($rtoi(delta_chips * 4294967296.0));
    longint span = longint'(code_length(ctx[p].param.band)) * 64'h1_0000_0000;
    bit glo = (ctx[p].param.band == BAND_GLO);
    longint unsigned now_blocks = glo ? (count_at(gcyc) >> 7) : (count_at(gcyc) >> 8);
    start_full = now_blocks + longint'($signed(16'(ctx[p].param.start_block - now_blocks[15:0])));
    // Sample m of the next epoch follows from the fraction left at the previous one
    n = first_epoch;
    for (int j = 1; j < k; j++) begin
      longint need = span - delta;
      longint steps = (need + rate - 1) / rate;
      delta = delta + steps * rate - span;
      n += steps;
    end
    return glo ? 2 * (64 * start_full + n) : 4 * (64 * start_full + n);
  endfunction

  // SCENARIO
  `include "corr_scenario.svh"

  // DRIVER AND CHECKER
  task automatic check_store(ctx_store_t got);
    ctx_store_t want;
    if (exp_store.size() == 0) begin
      $error("unexpected store for slot %0d", got.slot);
      errors++;
      return;
    end
    want = exp_store.pop_front();
    if (!want.write) begin
      want.state = got.state;
    end
    if (got !== want) begin
      $error("store mismatch slot %0d\n got  %p\n want %p", got.slot, got, want);
      errors++;
    end
    n_store++;
  endtask

  task automatic check_dump(dump_t got);
    dump_t want;
    if (exp_dump.size() == 0) begin
      $error("unexpected dump %p", got);
      errors++;
      return;
    end
    want = exp_dump.pop_front();
    if (got !== want) begin
      $error("dump mismatch\n got  %p\n want %p", got, want);
      errors++;
    end
    if (got.kind == DUMP_KIND_DUMP && dump_tic_slot == got.slot && dump_tic_time == got.sample_time) begin
      dump_tic_seen[0] = 1;
    end
    if (got.kind == DUMP_KIND_STATUS) begin
      n_status++;
    end else begin
      n_dump++;
      n_short += got.flags.short_int;
      n_partial += got.flags.partial_valid;
      // Partial plus remainder equals total, with the remainder formed from the two model values
      if (got.flags.partial_valid) begin
        epl_t rem;
        rem.p_i = want.total.p_i - want.partial.p_i;
        rem.p_q = want.total.p_q - want.partial.p_q;
        if ((got.partial.p_i + rem.p_i !== got.total.p_i)
            || (got.partial.p_q + rem.p_q !== got.total.p_q)) begin
          $error("partial plus remainder differs from total");
          errors++;
        end
      end
    end
  endtask

  task automatic check_latch(latch_t got);
    latch_t want;
    if (exp_latch.size() == 0) begin
      $error("unexpected latch %p", got);
      errors++;
      return;
    end
    want = exp_latch.pop_front();
    if (got.tic_number == dump_tic_number && got.slot == dump_tic_slot) dump_tic_seen[1] = 1;
    if (got !== want) begin
      $error("latch mismatch\n got  %p\n want %p", got, want);
      errors++;
    end
    n_latch++;
  endtask

  task automatic apply_store(ctx_store_t st);
    int p = st.slot / NUM_ENGINE;
    if (st.write) begin
      ctx[p].carr  = st.state.carr;
      ctx[p].rates = st.state.rates;
      ctx[p].code  = st.state.code;
      ctx[p].ctrl  = st.state.ctrl;
    end
    if (st.events.started) state[p] = SLOT_RUNNING;
    if (st.events.stopped) state[p] = SLOT_IDLE;
    if (st.events.resync_lost) state[p] = SLOT_FAULTED;
    n_skip += st.events.skipped;
    n_late += st.events.rate_late + st.events.mode_late;
    n_applied += st.events.rate_applied + st.events.mode_applied;
    n_behind += st.write && st.state.ctrl.behind;
    n_pending += st.pending;
  endtask

  task automatic step_cycle();
    int rcyc;
    int phase;
    int cycle;
    sched_time_t t;
    t = '0;
    t.running = 1'b1;
    gcyc++;
    rcyc = int'(gcyc % 256);
    if (rcyc == 0 && gap_left == 0 && round_index >= max_rounds) begin
      gap_rounds = 4;
    end
    if (rcyc == 0 && gap_left == 0 && gap_rounds > 0) begin
      gap_left   = gap_rounds * 256;
      gap_rounds = 0;
      if (round_index < max_rounds) $display("[%0t] ring overrun gap starts", $time);
    end
    sample_count = count_at(gcyc);
    if (gap_left > 0) begin
      gap_left--;
      t.phase = 2'd3;
      t.cycle = 6'd63;
      time_s <= t;
      load   <= '0;
      for (int r = 0; r < NUM_RING; r++) bus[r] <= '0;
      return;
    end
    phase = rcyc / 64;
    cycle = rcyc % 64;
    t.phase = 2'(phase);
    t.cycle = 6'(cycle);
    t.round_start = (rcyc == 0);
    time_s <= t;
    if (rcyc == 0) begin
      round_index++;
      round_full[BAND_GLO]  = (sample_count >> 7) - 1;
      round_full[BAND_GPS]  = (sample_count >> 8) - 1;
      round_block[BAND_GLO] = 16'(round_full[BAND_GLO]);
      round_block[BAND_GPS] = 16'(round_full[BAND_GPS]);
    end

    // RING BUSES
    for (int r = 0; r < NUM_RING; r++) begin
      ring_bus_t b;
      iq_t s[64];
      b = '0;
      b.sample = {4'($urandom), 4'($urandom), 4'($urandom), 4'($urandom)};
      if (cycle < 32) begin
        b.valid = 1'b1;
        b.block = round_block[r%2];
        b.pair  = 5'(cycle);
        get_samples(r, b.block, s);
        b.sample[0] = s[2*cycle];
        b.sample[1] = s[2*cycle+1];
      end
      bus[r] = b;
    end

    // MODEL OF THE SERVED SLOT
    if (cycle == 0) begin
      ctx_load_t ld = pending_load[phase];
      corr_result res;
      iq_t s[64];
      int ring = 2 * ld.ctx.param.antenna + ld.ctx.param.band;
      get_samples(ring, round_block[ld.ctx.param.band], s);
      res = model.serve(ld, phase, round_block[ld.ctx.param.band], s, sample_count, tic);
      if (res.store.valid) exp_store.push_back(res.store);
      foreach (res.dumps[i]) exp_dump.push_back(res.dumps[i]);
      foreach (res.latches[i]) exp_latch.push_back(res.latches[i]);
      pending_load[phase] = '0;
    end

    // LOADS
    if (cycle == int'(LOAD_CYCLE)) begin
      int p = (phase + 1) % NUM_PHASE;
      ctx_load_t ld = '0;
      if (state[p] == SLOT_ARMED || state[p] == SLOT_RUNNING || fault_report[p]) begin
        ld.valid = 1'b1;
        ld.slot = 6'(NUM_ENGINE * p + ENGINE);
        ld.state = state[p];
        ld.disable_req = disable_req[p];
        ld.fault_report = fault_report[p];
        ld.rate_req = rate_req[p];
        ld.mode_req = mode_req[p];
        ld.generation = generation[p];
        ld.ctx = ctx[p];
        disable_req[p] = 0;
        fault_report[p] = 0;
      end
      pending_load[p] = ld;
      load <= ld;
    end else begin
      load <= '0;
    end

    if (rcyc == 250) begin
      scenario(round_index);
    end
  endtask

  // Handshakes complete on the next rising edge, so they are recorded with the ready just driven
  always @(negedge clk) begin
    if (rst_n) begin
      step_cycle();

      if (store.valid) begin
        check_store(store);
        apply_store(store);
      end

      dump_ready = ($urandom % 100) < dump_ready_pct;
      if (dump.valid && dump_ready) check_dump(dump);
      latch_ready = ($urandom % 100) < 50;
      if (latch.valid && latch_ready) check_latch(latch);

      // CODE WINDOW SERVICE
      cgen_rsp = '0;
      if (cgen_countdown > 0) begin
        cgen_countdown--;
        if (cgen_countdown == 0) cgen_rsp = cgen_next;
      end
      cgen_gnt = 1'b0;
      if (cgen_req.valid && cgen_countdown == 0) begin
        if (cgen_wait == 0) begin
          cgen_gnt = 1'b1;
          cgen_next.valid = 1'b1;
          for (int i = 0; i < CODE_WIN; i++) begin
            cgen_next.chips[i] = code_bit(cgen_req.band, cgen_req.prn, cgen_req.chip + i);
          end
          cgen_countdown = CGEN_LATENCY + 1;
          cgen_wait = $urandom % 8;
        end else begin
          cgen_wait--;
        end
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("rounds=%d", max_rounds)) max_rounds = 2400;
    dump_ready_pct = 40;
    make_codes();
    // PRN 1 starts with octal 1440
    for (int n = 0; n < 10; n++) begin
      if (gps_code[1][n] !== 1'(10'b1100100000 >> (9 - n))) begin
        $error("GPS PRN 1 code table is wrong");
        errors++;
      end
    end
    model = new();
    errors = 0;
    gcyc = 64'hFFFF_FFFF_FFFF_FFFF;
    round_index = 0;
    gap_rounds = 0;
    gap_left = 0;
    cgen_wait = 0;
    cgen_countdown = 0;
    foreach (state[p]) begin
      state[p] = SLOT_IDLE;
      generation[p] = 4'($urandom);
      ctx[p] = '0;
      pending_load[p] = '0;
      disable_req[p] = 0;
      fault_report[p] = 0;
    end
    time_s = '0;
    bus = '0;
    load = '0;
    tic = '0;
    sample_count = '0;
    cgen_gnt = 1'b0;
    cgen_rsp = '0;
    dump_ready = 1'b0;
    latch_ready = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (round_index >= max_rounds);
    repeat (300) @(posedge clk);
    dump_ready_pct = 100;
    repeat (300) @(posedge clk);
    $display("stores %0d dumps %0d (short %0d, partial %0d) status %0d latches %0d", n_store,
             n_dump, n_short, n_partial, n_status, n_latch);
    $display("skips %0d late %0d applied %0d behind-stores %0d pending-stores %0d rounds %0d",
             n_skip, n_late, n_applied, n_behind, n_pending, round_index);
    if (exp_store.size() != 0 || exp_dump.size() != 0 || exp_latch.size() != 0) begin
      $error("outputs missing: %0d stores, %0d dumps, %0d latches", exp_store.size(),
             exp_dump.size(), exp_latch.size());
      errors++;
    end
    scenario_final_checks();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end


  localparam longint unsigned WATCHDOG_DEFAULT = 64'd2_000_000;

  `include "lmk_watchdog.svh"

endmodule
