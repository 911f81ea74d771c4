// Search unit testbench against the search model, with a snapshot memory and code generator port of its own.
module tb_acq;

  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_model_pkg::*;

  localparam longint unsigned WATCHDOG_DEFAULT = 40_000_000;
  localparam int unsigned CGEN_LATENCY = 5;
  localparam real TWO_PI = 6.283185307179586;

  // Give-up time past the passes, far above any setup, for a search that never ends
  localparam longint unsigned DONE_MARGIN = 200_000;
  localparam int unsigned START_CYCLES = 4;

  logic         clk;
  logic         rst_n;
  acq_cfg_t     cfg;
  snap_cfg_t    snap_cfg;
  snap_status_t snap_status;
  acq_status_t  status;
  logic         done;
  logic         busy;
  logic         snap_busy;
  logic         rd_req;
  logic [SNAP_ADDR_W-1:0] rd_addr;
  logic [63:0]  rd_data;
  cgen_req_t    cgen_req;
  logic         cgen_gnt;
  cgen_rsp_t    cgen_rsp;
  rec_t         rec;
  logic         rec_valid;
  logic         rec_ready;

  lmk_acq dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .snap_cfg_i   (snap_cfg),
      .snap_status_i(snap_status),
      .status_o     (status),
      .done_o       (done),
      .busy_o       (busy),
      .snap_busy_i  (snap_busy),
      .rd_req_o     (rd_req),
      .rd_addr_o    (rd_addr),
      .rd_data_i    (rd_data),
      .cgen_req_o   (cgen_req),
      .cgen_gnt_i   (cgen_gnt),
      .cgen_rsp_i   (cgen_rsp),
      .rec_o        (rec),
      .rec_valid_o  (rec_valid),
      .rec_ready_i  (rec_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "lmk_watchdog.svh"

  lmk_model_snap   snap;
  lmk_model_search search;
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     searches;

  // KNOBS
  int unsigned     grant_stall = 12;   // most cycles a code request waits, as behind twelve engines
  int unsigned     ready_percent = 30;
  bit              long_run;

  // Errors are counted and the run goes on, so one run reports every failing check
  function automatic void fail(string text);
    errors++;
    if (errors <= 50) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // SNAPSHOT MEMORY
  longint unsigned reads;
  longint unsigned word0_cycles[$];

  // The snapshot unit gives the word two cycles after its request
  logic [63:0] rd_word;

  always @(posedge clk) begin
    rd_data <= rd_word;
    if (rst_n && rd_req) begin
      rd_word <= snap.memory[rd_addr];
      reads++;
      if (snap_busy) fail($sformatf("snapshot read of word %0d while a capture runs", rd_addr));
      if (!snap.known[rd_addr]) fail($sformatf("read of snapshot word %0d, never written", rd_addr));
      if (rd_addr == 0) word0_cycles.push_back(cycle);
    end else begin
      rd_word <= {$urandom, $urandom};
    end
  end

  // CODE GENERATOR PORT 12
  typedef struct {
    longint unsigned due;
    cgen_req_t       req;
  } cgen_job_t;

  cgen_job_t  cgen_jobs[$];
  cgen_req_t  held;
  bit         holding;
  int unsigned stall;
  int unsigned windows;

  always @(posedge clk) begin
    cgen_rsp <= '0;
    if (!rst_n) begin
      holding <= 1'b0;
      cgen_jobs.delete();
    end else begin
      if (cgen_jobs.size() > 0 && cgen_jobs[0].due == cycle + 1) begin
        automatic cgen_job_t job = cgen_jobs.pop_front();
        cgen_rsp.valid <= 1'b1;
        for (int i = 0; i < CODE_WIN; i++)
          cgen_rsp.chips[i] <= lmk_model_code::chip(job.req.band, job.req.prn,
                                                     (int'(job.req.chip) + i) % lmk_model_code::length(job.req.band));
      end
      if (cgen_req.valid) begin
        if (holding && cgen_req != held)
          fail($sformatf("code request changed before its grant: %p then %p", held, cgen_req));
        if (cgen_gnt) begin
          cgen_job_t job;
          job.due = cycle + CGEN_LATENCY;
          job.req = cgen_req;
          cgen_jobs.push_back(job);
          windows++;
          holding <= 1'b0;
        end else begin
          holding <= 1'b1;
          held <= cgen_req;
        end
      end else if (holding) begin
        fail("code request dropped before its grant");
        holding <= 1'b0;
      end
    end
  end

  // Grant is registered, as from the arbiter: decided in the cycle before from a request that is
  // still held, after a random wait, and never in two cycles in a row
  logic gnt_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_q <= 1'b0;
      stall <= $urandom_range(grant_stall);
    end else begin
      gnt_q <= cgen_req.valid && !gnt_q && stall == 0;
      if (!cgen_req.valid || gnt_q) stall <= $urandom_range(grant_stall);
      else if (stall > 0) stall <= stall - 1;
    end
  end
  assign cgen_gnt = gnt_q;

  // RECORD SINK
  rec_t         taken[$];
  longint unsigned taken_cycle[$];

  always @(posedge clk) begin
    if (!rst_n) rec_ready <= 1'b0;
    else begin
      if (rec_valid && rec_ready) begin
        taken.push_back(rec);
        taken_cycle.push_back(cycle);
      end
      rec_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // Cycle of the last done pulse, sampled like the record handshake
  longint unsigned done_seen;
  int unsigned     done_pulses;
  always @(posedge clk) begin
    if (rst_n && done) begin
      done_seen <= cycle;
      done_pulses <= done_pulses + 1;
    end
  end

  // The record is offered from the cycle after done_o until it is taken
  bit record_due;
  bit taken_before;
  int unsigned early_offers;
  always @(posedge clk) begin
    if (!rst_n) record_due <= 1'b0;
    else begin
      if (rec_valid && !record_due) begin
        early_offers++;
        if (early_offers <= 3) fail($sformatf("record offered on cycle %0d, done_o %0d, before the cycle after done_o",
                                            cycle, done));
      end
      if (done) record_due <= 1'b1;
      else if (rec_valid && rec_ready) record_due <= 1'b0;

      // busy_o falls in the cycle after the record is taken
      if (rec_valid && rec_ready && !busy) fail($sformatf("record taken on cycle %0d without busy_o", cycle));
      if (taken_before && busy) fail($sformatf("busy_o still high on cycle %0d, the cycle after the record was taken", cycle));
      taken_before <= rec_valid && rec_ready;
    end
  end

  // Valid is held with a stable record until ready
  rec_t last_offer;
  bit   offered;
  always @(posedge clk) begin
    if (!rst_n) offered <= 1'b0;
    else begin
      if (offered && !rec_valid) fail("record valid dropped before ready");
      if (offered && rec_valid && rec != last_offer) fail("record changed while offered");
      offered <= rec_valid && !rec_ready;
      last_offer <= rec;
    end
  end

  // SNAPSHOT CONTENTS
  // Planted signal at a lag and carrier rate in half-chip samples, with Gaussian noise of unit
  // sigma, quantized like the snapshot requantizer at one sigma
  function automatic real gaussian();
    real u1 = (real'($urandom) + 1.0) / 4294967296.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic bit [1:0] quantize(real v);
    bit sign = v < 0.0;
    bit big = (v < 0.0 ? -v : v) >= 1.0;
    return {sign, sign ^ big};
  endfunction

  function automatic void fill(band_e band, int unsigned prn, int unsigned samples, int unsigned lag,
                               real cycles_per_sample, real amplitude, real noise);
    int unsigned length = lmk_model_code::length(band);
    for (int w = 0; w < SNAP_WORDS; w++) begin
      snap.memory[w] = {$urandom, $urandom};
      snap.known[w] = w < (samples + 15) / 16;
    end
    for (int k = 0; k < samples; k++) begin
      real sign = lmk_model_code::chip(band, prn, ((lag + k) / 2) % length) ? -1.0 : 1.0;
      real angle = TWO_PI * cycles_per_sample * k;
      real vi = amplitude * sign * $cos(angle) + noise * gaussian();
      real vq = amplitude * sign * $sin(angle) + noise * gaussian();
      snap.memory[k / 16][4 * (k % 16) +: 4] = {quantize(vq), quantize(vi)};
    end
    for (int k = samples; k < 16 * ((samples + 15) / 16); k++) snap.memory[k / 16][4 * (k % 16) +: 4] = 4'h0;
  endfunction

  // DRIVERS
  // With from_reset set the start comes in the first cycle out of reset
  task automatic pulse_start(acq_cfg_t value, bit from_reset = 1'b0);
    @(negedge clk);
    if (from_reset) rst_n <= 1'b1;
    cfg <= value;
    cfg.start <= 1'b1;
    @(negedge clk);
    cfg.start <= 1'b0;
  endtask

  function automatic acq_cfg_t make_cfg(lmk_model_search_cfg_t s);
    acq_cfg_t c = '0;
    c.prn = PRN_W'(s.prn);
    c.band = s.band;
    c.lag_first = 8'(s.lag_first);
    c.lag_count = 8'(s.lag_count);
    c.bin_first = s.bin_first;
    c.bin_count = 8'(s.bin_count);
    c.bin_spacing = s.bin_spacing;
    c.coherent = 4'(s.coherent);
    c.noncoherent = 8'(s.noncoherent);
    return c;
  endfunction

  task automatic set_snapshot(band_e band, bit half, int unsigned length, int fdma,
                              longint unsigned start_sample);
    @(negedge clk);
    snap_cfg = '0;
    snap_cfg.band = band;
    snap_cfg.half = half;
    snap_cfg.length = 17'(length);
    snap_cfg.fdma = FDMA_W'(fdma);
    snap_status = '0;
    snap_status.done = 1'b1;
    snap_status.complete = 1'b1;
    snap_status.start_sample = start_sample;
    snap_status.phase = $urandom;
  endtask

  // One search against the model: results, record, timing and read order
  task automatic run_search(string label, lmk_model_search_cfg_t s, int fdma,
                            int expected_lag = -1, int expected_bin = 40000, bit from_reset = 1'b0);
    acq_cfg_t c = make_cfg(s);
    longint unsigned start_cycle;
    longint unsigned done_cycle;
    longint unsigned pass_cycles;
    lmk_model_rec expected;
    int unsigned records_before = taken.size();

    search.run(snap, s);
    expected = search.record(s.band, s.prn, fdma, snap_status.start_sample);
    word0_cycles.delete();
    windows = 0;
    done_pulses = 0;
    pulse_start(c, from_reset);
    start_cycle = cycle - 1;

    // The specification gives no cycle for busy, so a few are allowed
    repeat (START_CYCLES) @(posedge clk);
    #1;
    if (!status.busy || !busy) fail($sformatf("%s: not busy %0d cycles after an accepted start", label, START_CYCLES));
    if (status.done || status.rejected) fail($sformatf("%s: done or rejected left set by the start", label));

    pass_cycles = longint'(search.passes) * search.pass_samples;
    while (!done && cycle - start_cycle < pass_cycles + DONE_MARGIN) @(posedge clk);
    if (!done) begin
      fail($sformatf("%s: no done within %0d cycles of the start (busy %0d, %0d code windows, %0d word 0 reads)",
                     label, pass_cycles + DONE_MARGIN, busy, windows, word0_cycles.size()));
      return;
    end
    done_cycle = cycle;
    $display("%s: %0d passes of %0d samples, %0d cycles from start to done, %0d beyond the passes",
             label, search.passes, search.pass_samples, done_cycle - start_cycle,
             longint'(done_cycle - start_cycle) - longint'(pass_cycles));
    if (long_run) $display("FIGURE unit_search_cycles %0d", done_cycle - start_cycle);
    if (done_cycle - start_cycle < pass_cycles)
      fail($sformatf("%s: done %0d cycles after the start, the passes alone take %0d", label,
                     done_cycle - start_cycle, pass_cycles));

    // Results change in the cycle of done
    @(posedge clk);
    #1;
    if (!status.done) fail($sformatf("%s: status done not set after done_o", label));
    for (int e = 0; e < ACQ_PEAKS; e++) begin
      if (status.peak[e].power != search.peak[e].power || status.peak[e].lag != search.peak[e].lag ||
          status.peak[e].bin != search.peak[e].bin[7:0])
        fail($sformatf("%s: peak %0d is power %0d lag %0d bin %0d, model power %0d lag %0d bin %0d",
                       label, e, status.peak[e].power, status.peak[e].lag, $signed(status.peak[e].bin),
                       search.peak[e].power, search.peak[e].lag, $signed(search.peak[e].bin)));
    end
    if (status.noise_sum != search.noise_sum || status.noise_count != search.noise_count)
      fail($sformatf("%s: noise floor %0d over %0d cells, model %0d over %0d", label, status.noise_sum,
                     status.noise_count, search.noise_sum, search.noise_count));
    if (expected_lag >= 0 && (search.peak[0].lag != expected_lag || $signed(search.peak[0].bin) != expected_bin))
      fail($sformatf("%s: the model's strongest cell is lag %0d bin %0d, the planted signal lag %0d bin %0d",
                     label, search.peak[0].lag, $signed(search.peak[0].bin), expected_lag, expected_bin));

    // Read order: every pass starts at word 0, one pass every K cycles
    if (word0_cycles.size() != search.passes)
      fail($sformatf("%s: word 0 read %0d times in %0d passes", label, word0_cycles.size(), search.passes));
    for (int p = 1; p < word0_cycles.size(); p++)
      if (word0_cycles[p] - word0_cycles[p-1] != search.pass_samples) begin
        fail($sformatf("%s: pass %0d began %0d cycles after the one before, a pass takes %0d", label, p,
                       word0_cycles[p] - word0_cycles[p-1], search.pass_samples));
        break;
      end

    // Record
    while (busy && cycle - done_cycle < DONE_MARGIN) @(posedge clk);
    if (taken.size() != records_before + 1)
      fail($sformatf("%s: %0d records taken, expected one", label, taken.size() - records_before));
    else begin
      rec_t r = taken[$];
      lmk_model_rec got = new(r.kind, r.slot);
      string field;
      string want;
      string seen;
      got.flags = r.flags;
      got.sample_time = r.sample_time;
      got.aux = r.aux;
      for (int w = 0; w < 12; w++) got.word[w] = r.payload[32 * w +: 32];
      field = expected.differ(got, want, seen);
      if (field != "") fail($sformatf("%s: record field %s expected %s, observed %s", label, field, want, seen));
      if (done_pulses != 1) fail($sformatf("%s: %0d done pulses", label, done_pulses));
      if (taken_cycle[$] <= done_seen)
        fail($sformatf("%s: record taken on cycle %0d, done on cycle %0d", label, taken_cycle[$], done_seen));
    end
    searches++;
  endtask

  // A start that must be rejected, during a search or idle
  task automatic expect_reject(string label, lmk_model_search_cfg_t s);
    acq_cfg_t c = make_cfg(s);
    bit was_busy = busy;
    pulse_start(c);
    repeat (START_CYCLES) @(posedge clk);
    #1;
    if (!status.rejected) fail($sformatf("%s: start not rejected", label));
    if (status.busy != was_busy) fail($sformatf("%s: busy changed by a rejected start", label));
  endtask

  function automatic lmk_model_search_cfg_t window(band_e band, int unsigned prn, int unsigned lag_first,
                                                   int unsigned lag_count, int bin_first,
                                                   int unsigned bin_count, bit [31:0] spacing,
                                                   int unsigned coherent, int unsigned noncoherent);
    lmk_model_search_cfg_t s;
    s.band = band;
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

  // SCENARIOS
  initial begin
    int unsigned seed;
    lmk_model_search_cfg_t s;
    int unsigned prn;
    int unsigned lag;
    int bin;
    bit [31:0] spacing;
    int unsigned samples;

    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    long_run = $test$plusargs("LONG");
    snap = new();
    search = new();
    cycle = 0;
    cfg = '0;
    snap_cfg = '0;
    snap_status = '0;
    snap_busy = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    if (status != '0 || busy || rec_valid) fail("status, busy or record not idle after reset");

    if (long_run) begin
      // Full window: 16 lag groups by 41 bins over 4 ms of GPS
      prn = $urandom_range(1, 32);
      lag = $urandom_range(0, 2045);
      bin = $urandom_range(0, 40) - 20;
      spacing = 32'(longint'(500.0 / 2.046e6 * 4294967296.0));
      fill(BAND_GPS, prn, 8184, lag, real'(bin) * 500.0 / 2.046e6 + 0.1 * 500.0 / 2.046e6, 0.5, 1.0);
      set_snapshot(BAND_GPS, 1'b0, 8184, 0, 64'(40_000 + $urandom_range(1000)));
      s = window(BAND_GPS, prn, 0, 16, -20, 41, spacing, 1, 4);
      run_search("full window", s, 0, lag, bin);
    end else begin
      // GPS, planted signal inside a two-group window
      prn = $urandom_range(1, 37);
      lag = 128 * 3 + $urandom_range(0, 255);
      bin = $urandom_range(0, 4) - 2;
      spacing = 32'(longint'(1000.0 / 2.046e6 * 4294967296.0));
      samples = 2 * 2046 + $urandom_range(0, 40);
      fill(BAND_GPS, prn, samples, lag, real'(bin) * 1000.0 / 2.046e6, 0.6, 1.0);
      set_snapshot(BAND_GPS, 1'b0, samples, 0, {$urandom, $urandom} >> 20);
      s = window(BAND_GPS, prn, 3, 2, -2, 5, spacing, 1, 2);
      run_search("GPS two groups", s, 0, lag, bin);

      // Reset in the middle of a search, and a start in the first cycle out of reset
      pulse_start(make_cfg(s));
      repeat (1500) @(posedge clk);
      @(negedge clk);
      rst_n <= 1'b0;
      repeat (3) begin
        @(posedge clk);
        #1;
        if (status != '0 || busy || done || rec_valid || rd_req || cgen_req.valid)
          fail("outputs not idle in reset");
      end
      run_search("GPS two groups after a reset", s, 0, lag, bin, 1'b1);

      // GLONASS at 1.022 Msps, with a coherent length of 2 ms and the hypothesis wrap
      lag = 128 * 7 + $urandom_range(0, 127);
      bin = $urandom_range(0, 2) - 1;
      spacing = 32'(longint'(250.0 / 1.022e6 * 4294967296.0));
      samples = 2 * 1022 * 2;
      fill(BAND_GLO, 0, samples, lag % 1022, real'(bin) * 250.0 / 1.022e6, 0.6, 1.0);
      set_snapshot(BAND_GLO, 1'b1, samples, -7, {$urandom, $urandom} >> 20);
      s = window(BAND_GLO, 0, 7, 1, -1, 3, spacing, 2, 1);
      run_search("GLONASS channel -7", s, -7, lag, bin);

      // Random windows on noise, with bins far out and a wide 16-bit bin index
      samples = 2046 * 3;
      fill(BAND_GPS, 9, samples, 100, 0.0, 0.0, 1.0);
      set_snapshot(BAND_GPS, 1'b0, samples, 0, 64'h0000_1234_5678_9ABC);
      s = window(BAND_GPS, 9, 15, 2, -300, 3, 32'h0040_0000, 3, 1);
      run_search("GPS noise, lags past 2,046", s, 0);
      s = window(BAND_GPS, 9, 0, 1, 126, 4, 32'h0013_0000, 1, 3);
      run_search("GPS noise, bins across 127", s, 0);

      // Noiseless strong signal near the largest coherent sums
      samples = 2046 * 30;
      fill(BAND_GPS, 4, samples, 300, 0.0, 3.0, 0.0);
      set_snapshot(BAND_GPS, 1'b0, samples, 0, 64'd7);
      s = window(BAND_GPS, 4, 2, 1, 0, 1, 32'h0, 10, 3);
      run_search("GPS strong signal, 10 ms coherent", s, 0, 300, 0);

      // Record held back by the record unit
      ready_percent = 2;
      samples = 1022;
      fill(BAND_GLO, 0, samples, 40, 0.0, 0.8, 1.0);
      set_snapshot(BAND_GLO, 1'b1, samples, 5, 64'd99);
      s = window(BAND_GLO, 0, 0, 1, 0, 1, 32'h0, 1, 1);
      run_search("GLONASS slow record intake", s, 5, 40, 0);
      ready_percent = 30;

      // REJECTED STARTS
      samples = 2046 * 2;
      fill(BAND_GPS, 1, samples, 10, 0.0, 0.5, 1.0);
      set_snapshot(BAND_GPS, 1'b0, samples, 0, 64'd5);
      expect_reject("coherent 0", window(BAND_GPS, 1, 0, 1, 0, 1, 0, 0, 1));
      expect_reject("coherent 11", window(BAND_GPS, 1, 0, 1, 0, 1, 0, 11, 1));
      expect_reject("noncoherent 0", window(BAND_GPS, 1, 0, 1, 0, 1, 0, 1, 0));
      expect_reject("no lag group", window(BAND_GPS, 1, 0, 0, 0, 1, 0, 1, 1));
      expect_reject("no bin", window(BAND_GPS, 1, 0, 1, 0, 0, 0, 1, 1));
      expect_reject("band differs", window(BAND_GLO, 1, 0, 1, 0, 1, 0, 1, 1));
      expect_reject("longer than the snapshot", window(BAND_GPS, 1, 0, 1, 0, 1, 0, 1, 3));
      set_snapshot(BAND_GPS, 1'b1, samples, 0, 64'd5);
      expect_reject("GPS at 1.022 Msps", window(BAND_GPS, 1, 0, 1, 0, 1, 0, 1, 1));
      set_snapshot(BAND_GLO, 1'b0, samples, 0, 64'd5);
      expect_reject("GLONASS at 2.046 Msps", window(BAND_GLO, 0, 0, 1, 0, 1, 0, 1, 1));
      set_snapshot(BAND_GPS, 1'b0, samples, 0, 64'd5);
      @(negedge clk);
      snap_busy <= 1'b1;
      expect_reject("capture running", window(BAND_GPS, 1, 0, 1, 0, 1, 0, 1, 1));
      @(negedge clk);
      snap_busy <= 1'b0;
      snap_cfg.start <= 1'b1;
      expect_reject("capture start in the same cycle", window(BAND_GPS, 1, 0, 1, 0, 1, 0, 1, 1));
      @(negedge clk);
      snap_cfg.start <= 1'b0;

      // A start during a search is rejected and the search goes on
      fork
        run_search("GPS search with a second start", window(BAND_GPS, 1, 0, 1, -1, 3, 32'h0020_0000, 1, 2), 0, 10, 0);
        begin
          repeat (3000) @(posedge clk);
          expect_reject("start during a search", window(BAND_GPS, 1, 0, 1, 0, 1, 0, 1, 1));
        end
      join
    end

    repeat (20) @(posedge clk);
    $display("%0d searches, %0d code windows in the last, %0d snapshot reads", searches, windows, reads);
    if (errors > 0) $fatal(1, "unit_acq: %0d errors", errors);
    $display("unit_acq: all checks passed");
    $finish;
  end

  // INVARIANTS
  always @(posedge clk) begin
    if (rst_n && done && !busy) fail("done_o without busy_o");
    if (rst_n && rd_req && !status.busy) fail("snapshot read while no search runs");
  end

endmodule
