// Design testbench of the snapshot capture and the search, with reference calculations of its own.
module tb_acq_design;

  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_rec_pkg::*;

  localparam longint unsigned WATCHDOG_DEFAULT = 18_000_000;
  localparam real TWO_PI = 6.283185307179586;
  localparam int unsigned GPS_SAMPLES = 140_000;
  localparam int unsigned GLO_SAMPLES = 280_000;
  localparam int unsigned SIGNAL_ANT_GPS = 1;
  localparam int unsigned SIGNAL_ANT_GLO = 2;
  localparam int unsigned GPS_PRN = 3;
  localparam int GLO_CHANNEL = -3;
  localparam real GPS_DOPPLER = 1000.0;
  localparam real GLO_DOPPLER = -700.0;
  localparam real GPS_CODE_START = 37.25;  // chips at band sample 0
  localparam real GLO_CODE_START = 211.6;
  localparam real SIGNAL_AMPLITUDE = 1.5;
  localparam real NOISE_SIGMA = 3.0;
  localparam longint unsigned SEARCH_TARGET = 5_500_000;
`ifdef LMK_ACQ_BUDGET
  localparam string TEST_NAME = "unit_acq_budget";
`elsif LMK_ACQ_WRAP
  localparam string TEST_NAME = "unit_acq_wrap";
`else
  localparam string TEST_NAME = "unit_acq_design";
`endif

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "lmk_watchdog.svh"

  int errors;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // CODES
  bit gps_code[GPS_CODE_LEN];
  bit glo_code[GLO_CODE_LEN];

  // PRN 3 selects G2 stages 4 and 8.
  task automatic build_codes();
    bit [10:1] g1;
    bit [10:1] g2;
    bit [ 9:1] glo;
    g1 = '1;
    g2 = '1;
    for (int chip = 0; chip < GPS_CODE_LEN; chip++) begin
      bit f1;
      bit f2;
      gps_code[chip] = g1[10] ^ g2[4] ^ g2[8];
      f1 = g1[3] ^ g1[10];
      f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      g1 = {g1[9:1], f1};
      g2 = {g2[9:1], f2};
    end
    glo = '1;
    for (int chip = 0; chip < GLO_CODE_LEN; chip++) begin
      bit f;
      glo_code[chip] = glo[7];
      f = glo[5] ^ glo[9];
      glo = {glo[8:1], f};
    end
  endtask

  // BAND SIGNALS
  iq_t gps_signal[GPS_SAMPLES];
  iq_t glo_signal[GLO_SAMPLES];

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1_000_000, 1))) / 1_000_001.0;
    u2 = (real'($urandom_range(1_000_000, 0))) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic logic signed [3:0] quantize(real value);
    int level;
    level = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (level > 7) level = 7;
    if (level < -8) level = -8;
    return 4'(level);
  endfunction

  task automatic build_signals();
    for (int n = 0; n < GPS_SAMPLES; n++) begin
      real x;
      real phase;
      real sign;
      x = GPS_CODE_START + 0.1023 * n;
      sign = gps_code[int'($floor(x))%GPS_CODE_LEN] ? -1.0 : 1.0;
      phase = TWO_PI * GPS_DOPPLER * n / 10.0e6;
      gps_signal[n].i = quantize(SIGNAL_AMPLITUDE * sign * $cos(phase) + NOISE_SIGMA * gauss());
      gps_signal[n].q = quantize(SIGNAL_AMPLITUDE * sign * $sin(phase) + NOISE_SIGMA * gauss());
    end
    for (int n = 0; n < GLO_SAMPLES; n++) begin
      real x;
      real phase;
      real sign;
      x = GLO_CODE_START + 0.02555 * n;
      sign = glo_code[int'($floor(x))%GLO_CODE_LEN] ? -1.0 : 1.0;
      phase = TWO_PI * (GLO_CHANNEL * 562.5e3 + GLO_DOPPLER) * n / 20.0e6;
      glo_signal[n].i = quantize(SIGNAL_AMPLITUDE * sign * $cos(phase) + NOISE_SIGMA * gauss());
      glo_signal[n].q = quantize(SIGNAL_AMPLITUDE * sign * $sin(phase) + NOISE_SIGMA * gauss());
    end
  endtask

  // Rings without a signal carry a fixed pattern, so a wrong source shows in the memory check.
  function automatic iq_t band_sample(int unsigned ant, band_e band, longint unsigned n);
    iq_t value;
    if (band == BAND_GPS && ant == SIGNAL_ANT_GPS) return gps_signal[n];
    if (band == BAND_GLO && ant == SIGNAL_ANT_GLO) return glo_signal[n];
    value.i = 4'(n * 7 + ant);
    value.q = 4'(n * 3 + 5 * ant + int'(band));
    return value;
  endfunction

  // RING BUSES
  // A round every 256 cycles. Round r shows GLONASS block r and GPS block (r - 1) / 2. From round
  // lost_round on, every GLONASS ring shows block r + 1, so block lost_round is never shown.
  ring_bus_t   [NUM_RING-1:0] bus;
  sched_time_t                sched_time;
  int unsigned                round_q;
  int unsigned                cycle_q;
  int unsigned                lost_round = 32'hFFFF_FFFF;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= 0;
      cycle_q <= 0;
    end else if (cycle_q == ROUND_CYCLES - 1) begin
      cycle_q <= 0;
      round_q <= round_q + 1;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  always_comb begin
    int unsigned pair;
    bus = '0;
    pair = cycle_q % PHASE_CYCLES;
    sched_time = '0;
    sched_time.round_start = cycle_q == 0;
    sched_time.phase = PHASE_W'(cycle_q / PHASE_CYCLES);
    sched_time.cycle = CYCLE_W'(pair);
    sched_time.running = 1'b1;
    if (rst_n && pair < PAIRS_PER_BLOCK) begin
      for (int ring = 0; ring < NUM_RING; ring++) begin
        band_e  band;
        longint block;
        band  = band_e'(ring % 2);
        block = band == BAND_GLO ? longint'(round_q) + longint'(round_q >= lost_round)
                                 : (longint'(round_q) - 1) / 2;
        if (band == BAND_GLO || round_q >= 1) begin
          bus[ring].valid = 1'b1;
          bus[ring].block = BLOCK_W'(block);
          bus[ring].pair  = PAIR_W'(pair);
          for (int lane = 0; lane < 2; lane++) begin
            bus[ring].sample[lane] = band_sample(ring / 2, band, 64 * block + 2 * pair + lane);
          end
        end
      end
    end
  end

  // Newest block shown on each band before the current cycle
  longint shown_newest[NUM_BAND];

  always @(posedge clk) begin
    for (int band = 0; band < NUM_BAND; band++) begin
      if (!rst_n) begin
        shown_newest[band] = -1;
      end else if (bus[band].valid && bus[band].pair == 0) begin
        if ($signed(BLOCK_W'(bus[band].block - BLOCK_W'(shown_newest[band]))) > 0) begin
          shown_newest[band] = shown_newest[band] +
              $signed(BLOCK_W'(bus[band].block - BLOCK_W'(shown_newest[band])));
        end
      end
    end
  end

  // DEVICES UNDER TEST
  snap_cfg_t                      snap_cfg;
  snap_status_t                   snap_status;
  logic                           snap_done;
  logic                           snap_busy;
  acq_cfg_t                       acq_cfg;
  acq_status_t                    acq_status;
  logic                           acq_done;
  logic                           acq_busy;
  logic                           acq_rd_req;
  logic         [SNAP_ADDR_W-1:0] acq_rd_addr;
  logic                           tb_rd_req;
  logic         [SNAP_ADDR_W-1:0] tb_rd_addr;
  logic                           rd_req;
  logic         [SNAP_ADDR_W-1:0] rd_addr;
  logic         [           63:0] rd_data;
  cgen_req_t    [   CGEN_REQ-1:0] cgen_req;
  logic         [   CGEN_REQ-1:0] cgen_gnt;
  cgen_rsp_t    [   CGEN_REQ-1:0] cgen_rsp;
  rec_t                           rec;
  logic                           rec_valid;
  logic                           rec_ready;

  assign rd_req  = acq_rd_req || tb_rd_req;
  assign rd_addr = acq_rd_req ? acq_rd_addr : tb_rd_addr;

  lmk_snap u_snap (
      .clk_i(clk),
      .rst_ni(rst_n),
      .time_i(sched_time),
      .bus_i(bus),
      .cfg_i(snap_cfg),
      .status_o(snap_status),
      .done_o(snap_done),
      .busy_o(snap_busy),
      .acq_busy_i(acq_busy),
      .rd_req_i(rd_req),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  lmk_acq u_acq (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(acq_cfg),
      .snap_cfg_i(snap_cfg),
      .snap_status_i(snap_status),
      .status_o(acq_status),
      .done_o(acq_done),
      .busy_o(acq_busy),
      .snap_busy_i(snap_busy),
      .rd_req_o(acq_rd_req),
      .rd_addr_o(acq_rd_addr),
      .rd_data_i(rd_data),
      .cgen_req_o(cgen_req[CGEN_ACQ_PORT]),
      .cgen_gnt_i(cgen_gnt[CGEN_ACQ_PORT]),
      .cgen_rsp_i(cgen_rsp[CGEN_ACQ_PORT]),
      .rec_o(rec),
      .rec_valid_o(rec_valid),
      .rec_ready_i(rec_ready)
  );

  lmk_cgen u_cgen (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (cgen_req),
      .gnt_o (cgen_gnt),
      .rsp_o (cgen_rsp)
  );

  // Engine ports load the arbiter with random requests, held until granted. Each port asks in
  // engine_load of four cycles.
  int unsigned engine_load = 3;

  for (genvar port = 0; port < NUM_ENGINE; port++) begin : g_load
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cgen_req[port] <= '0;
      end else if (!cgen_req[port].valid || cgen_gnt[port]) begin
        cgen_req[port].valid <= $urandom_range(3, 0) < engine_load;
        cgen_req[port].band  <= band_e'($urandom_range(1, 0));
        cgen_req[port].prn   <= PRN_W'($urandom_range(37, 1));
        cgen_req[port].chip  <= CHIP_W'($urandom_range(1022, 0));
      end
    end
  end

  // Record sink with random back-pressure
  rec_t record_seen;
  int   records;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_ready <= 1'b0;
      records = 0;
    end else begin
      if (rec_valid && rec_ready) begin
        record_seen = rec;
        records++;
      end
      rec_ready <= $urandom_range(2, 0) == 0;
    end
  end

  // Cycle numbers read at the falling edge, and the cycle in which each search began
  longint unsigned now;
  longint unsigned search_begin;
  longint unsigned search_done;

  always @(posedge clk) now++;

  always @(negedge clk) begin
    if (u_acq.feed_start) search_begin = now;
    if (acq_done) search_done = now;
  end

  // Refused starts, counted on the units' decisions so that a sticky status bit left by an earlier
  // refusal cannot pass a check
  int unsigned acq_refused;
  int unsigned snap_refused;

  always @(posedge clk) begin
    if (rst_n && u_acq.reject) acq_refused++;
    if (rst_n && u_snap.reject) snap_refused++;
  end

  task automatic expect_acq_refused(input int unsigned count_before, input string text);
    repeat (3) @(negedge clk);
    if (acq_refused != count_before + 1 || !acq_status.rejected) fail(text);
  endtask

  task automatic expect_snap_refused(input int unsigned count_before, input string text);
    repeat (2) @(negedge clk);
    if (snap_refused != count_before + 1 || !snap_status.rejected) fail(text);
  endtask

  // Interrupt pulse checks
  always @(posedge clk) begin
    if (rst_n && snap_done && $past(snap_done)) fail("snapshot done longer than one cycle");
    if (rst_n && acq_done && $past(acq_done)) fail("search done longer than one cycle");
  end

  // SNAPSHOT REFERENCE
  localparam longint unsigned FDMA_STEP = 120_795_955;

  int ref_cos[32];
  int ref_sin[32];
  bit [63:0] ref_memory[SNAP_WORDS];

  function automatic int round_away(real value);
    return value >= 0.0 ? $rtoi(value + 0.5) : -$rtoi(-value + 0.5);
  endfunction

  function automatic bit [31:0] ref_inc(band_e band, bit half);
    real rate;
    real band_rate;
    rate = half ? 1.022e6 : 2.046e6;
    band_rate = band == BAND_GLO ? 20.0e6 : 10.0e6;
    return 32'(longint'($floor(rate / band_rate * 4294967296.0 + 0.5)));
  endfunction

  task automatic reference_capture(input int unsigned ant, input band_e band, input int fdma,
                                   input bit half, input int unsigned length,
                                   input longint first_block, output longint unsigned start,
                                   output bit [31:0] phase);
    bit [31:0] inc;
    bit [31:0] step;
    longint unsigned n;
    longint unsigned first_n;
    longint level;
    int sum_i;
    int sum_q;
    int count;
    inc = ref_inc(band, half);
    step = band == BAND_GLO ? 32'(longint'(fdma) * longint'(FDMA_STEP)) : 32'd0;
    n = 64 * first_block;
    while (32'(n * inc) >= inc) n++;
    first_n = n;
    start   = (band == BAND_GLO ? 2 : 4) * first_n;
    phase   = 32'(first_n * inc);
    level   = 0;
    sum_i   = 0;
    sum_q   = 0;
    count   = 0;
    for (int w = 0; w < SNAP_WORDS; w++) ref_memory[w] = 'x;
    while (count < length) begin
      iq_t sample;
      bit [31:0] mu;
      int index;
      if (n > first_n && 32'(n * inc) < inc) begin
        bit [1:0] code_i;
        bit [1:0] code_q;
        code_i = requantize(sum_i, level);
        code_q = requantize(sum_q, level);
        level  = level - level / 16 + (sum_i < 0 ? -sum_i : sum_i) + (sum_q < 0 ? -sum_q : sum_q);
        if (count % 16 == 0) ref_memory[count/16] = '0;
        ref_memory[count/16][4*(count%16)+:4] = {code_q, code_i};
        count++;
        sum_i = 0;
        sum_q = 0;
      end
      sample = band_sample(ant, band, n);
      mu = 32'((n - 64 * first_block) * step);
      index = int'(mu[31:27]);
      sum_i += int'(sample.i) * ref_cos[index] + int'(sample.q) * ref_sin[index];
      sum_q += int'(sample.q) * ref_cos[index] - int'(sample.i) * ref_sin[index];
      n++;
    end
  endtask

  function automatic bit [1:0] requantize(int value, longint level);
    bit sign;
    bit big;
    sign = value < 0;
    big  = 32 * longint'(sign ? -value : value) >= level + level / 4;
    return {sign, sign ^ big};
  endfunction

  // SEARCH REFERENCE
  typedef struct {
    longint unsigned power;
    int unsigned     lag;
    int              bin;
  } cell_t;

  cell_t           ref_peak        [ACQ_PEAKS];
  longint unsigned ref_noise_sum;
  longint unsigned ref_noise_count;

  task automatic reference_search(input acq_cfg_t cfg);
    int code_len;
    int pass_len;
    int period_len;
    code_len   = cfg.band == BAND_GLO ? GLO_CODE_LEN : GPS_CODE_LEN;
    period_len = 2 * code_len * int'(cfg.coherent);
    pass_len   = period_len * int'(cfg.noncoherent);
    foreach (ref_peak[i]) ref_peak[i] = '{0, 0, 0};
    ref_noise_sum   = 0;
    ref_noise_count = 0;
    for (int g = 0; g < int'(cfg.lag_count); g++) begin
      for (int b = 0; b < int'(cfg.bin_count); b++) begin
        int group;
        int bin;
        bit [31:0] rate;
        longint unsigned total[128];
        group = int'(cfg.lag_first) + g;
        bin   = int'(cfg.bin_first) + b;
        rate  = 32'(longint'(bin) * longint'(cfg.bin_spacing));
        for (int p = 0; p < int'(cfg.noncoherent); p++) begin
          longint sum_i[128];
          longint sum_q[128];
          foreach (sum_i[l]) begin
            sum_i[l] = 0;
            sum_q[l] = 0;
          end
          for (int k = p * period_len; k < (p + 1) * period_len; k++) begin
            bit [3:0] nibble;
            bit [31:0] theta;
            int level_i;
            int level_q;
            int x_i;
            int x_q;
            int j;
            nibble = ref_memory[k/16][4*(k%16)+:4];
            level_i = 2 * int'($signed(nibble[1:0])) + 1;
            level_q = 2 * int'($signed(nibble[3:2])) + 1;
            theta = 32'(longint'(k) * longint'(rate));
            j = int'(theta[31:27]);
            x_i = level_i * ref_cos[j] + level_q * ref_sin[j];
            x_q = level_q * ref_cos[j] - level_i * ref_sin[j];
            for (int l = 0; l < 128; l++) begin
              int chip;
              bit bit_value;
              chip = ((128 * group + l + k) / 2) % code_len;
              bit_value = cfg.band == BAND_GLO ? glo_code[chip] : gps_code[chip];
              sum_i[l] += bit_value ? -x_i : x_i;
              sum_q[l] += bit_value ? -x_q : x_q;
            end
          end
          for (int l = 0; l < 128; l++) begin
            longint unsigned q;
            q = longint'(sum_i[l] * sum_i[l] + sum_q[l] * sum_q[l]) >> 8;
            total[l] = p == 0 ? q : total[l] + q;
            if (total[l] > 64'hFFFF_FFFF) total[l] = 64'hFFFF_FFFF;
          end
        end
        for (int l = 0; l < 128; l++) begin
          cell_t entry;
          entry = '{total[l], 128 * group + l, bin};
          for (int i = 0; i < ACQ_PEAKS; i++) begin
            if (entry.power > ref_peak[i].power) begin
              for (int m = ACQ_PEAKS - 1; m > i; m--) ref_peak[m] = ref_peak[m-1];
              ref_peak[i] = entry;
              break;
            end
          end
          ref_noise_sum += total[l] >> 4;
          if (ref_noise_sum > 64'hFFFF_FFFF) ref_noise_sum = 64'hFFFF_FFFF;
          ref_noise_count++;
        end
      end
    end
  endtask

  // STIMULUS HELPERS
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic pulse_snap_start(input snap_cfg_t cfg);
    @(negedge clk);
    snap_cfg = cfg;
    snap_cfg.start = 1'b1;
    @(negedge clk);
    snap_cfg.start = 1'b0;
  endtask

  task automatic pulse_acq_start(input acq_cfg_t cfg);
    @(negedge clk);
    acq_cfg = cfg;
    acq_cfg.start = 1'b1;
    @(negedge clk);
    acq_cfg.start = 1'b0;
  endtask

  task automatic check_memory(input int unsigned length);
    for (int w = 0; w < (int'(length) + 15) / 16; w++) begin
      @(negedge clk);
      tb_rd_req  = 1'b1;
      tb_rd_addr = SNAP_ADDR_W'(w);
      @(negedge clk);
      tb_rd_req = 1'b0;
      @(negedge clk);
      if (rd_data !== ref_memory[w]) begin
        fail($sformatf("memory word %0d is %h, expected %h", w, rd_data, ref_memory[w]));
        if (errors > 10) return;
      end
    end
  endtask

  // One capture, checked against the reference
  task automatic capture(input int unsigned ant, input band_e band, input int fdma, input bit half,
                         input int unsigned length, input string name);
    snap_cfg_t cfg;
    longint first_block;
    longint unsigned start;
    bit [31:0] phase;
    int unsigned count_before;
    cfg = '0;
    cfg.antenna = ANT_W'(ant);
    cfg.band = band;
    cfg.fdma = FDMA_W'(fdma);
    cfg.length = 17'(length);
    cfg.half = half;
    @(negedge clk);
    first_block = shown_newest[band] + 2;
    snap_cfg = cfg;
    snap_cfg.start = 1'b1;
    @(negedge clk);
    snap_cfg.start = 1'b0;
    @(negedge clk);
    if (!snap_busy) fail({name, ": capture not started"});

    // A search start during the capture is rejected
    wait_cycles(100);
    begin
      acq_cfg_t search;
      search = '0;
      search.band = band;
      search.lag_count = 1;
      search.bin_count = 1;
      search.coherent = 1;
      search.noncoherent = 1;
      count_before = acq_refused;
      pulse_acq_start(search);
      expect_acq_refused(count_before, {name, ": search start during a capture not refused"});
      if (acq_busy) fail({name, ": search started during a capture"});
    end

    fork
      begin
        @(posedge clk iff snap_done);
      end
      begin
        reference_capture(ant, band, fdma, half, length, first_block, start, phase);
      end
    join
    @(negedge clk);
    if (snap_busy || !snap_status.done || snap_status.rejected) fail({name, ": status after done"});
    if (snap_status.start_sample != start) begin
      fail($sformatf("%s: start sample %0d, expected %0d", name, snap_status.start_sample, start));
    end
    if (snap_status.phase != phase) begin
      fail($sformatf("%s: phase %0d, expected %0d", name, snap_status.phase, phase));
    end
    check_memory(length);
    $display("%s: capture of %0d samples from block %0d checked, start sample %0d, phase %0d",
             name, length, first_block, start, phase);
  endtask

  // A GLONASS capture whose ring bus skips a block. It must end with done and rejected set,
  // complete and busy clear, and the next search must be refused.
  task automatic lost_block_capture(input int unsigned ant, input int unsigned length,
                                    input string name);
    snap_cfg_t cfg;
    acq_cfg_t search;
    int unsigned count_before;
    cfg = '0;
    cfg.antenna = ANT_W'(ant);
    cfg.band = BAND_GLO;
    cfg.fdma = FDMA_W'(1);
    cfg.length = 17'(length);
    cfg.half = 1'b1;
    pulse_snap_start(cfg);
    @(negedge clk);
    if (!snap_busy) fail({name, ": capture not started"});

    // Lose the block of the fourth round from now, well after the first block is taken
    lost_round = round_q + 4;
    do @(negedge clk); while (!(round_q == lost_round && cycle_q == 0));
    if (!snap_busy || snap_done) fail({name, ": capture not running when the block is lost"});
    if (bus[2*ant+int'(BAND_GLO)].block != BLOCK_W'(lost_round + 1)) begin
      fail({name, ": the bus does not skip a block"});
    end
    @(negedge clk);
    if (snap_done) fail({name, ": done pulse in the cycle after the skipped block"});
    @(negedge clk);
    if (!snap_done) fail({name, ": no done pulse two cycles after the skipped block"});
    if (snap_busy || snap_status.busy || !snap_status.done || !snap_status.rejected
        || snap_status.complete) begin
      fail($sformatf("%s: busy %0b, status busy %0b done %0b rejected %0b complete %0b", name,
                     snap_busy, snap_status.busy, snap_status.done, snap_status.rejected,
                     snap_status.complete));
    end

    // A search on the cut capture is refused
    search = '0;
    search.band = BAND_GLO;
    search.lag_count = 1;
    search.bin_count = 1;
    search.coherent = 1;
    search.noncoherent = 1;
    count_before = acq_refused;
    pulse_acq_start(search);
    expect_acq_refused(count_before, {name, ": search on a capture that lost a block not refused"});
    if (acq_busy) fail({name, ": search started on a capture that lost a block"});
    $display("%s: capture ended at lost block %0d", name, lost_round);
  endtask

  // One search, checked against the reference, the truth and the cycle budget
  task automatic search(input acq_cfg_t cfg, input int unsigned true_lag, input int true_bin,
                        input bit with_reference, input string name);
    longint unsigned start_cycle;
    longint unsigned cycles;
    longint unsigned pass_cycles;
    int code_len;
    int unsigned count_before;
    code_len = cfg.band == BAND_GLO ? GLO_CODE_LEN : GPS_CODE_LEN;
    pass_cycles = longint'(cfg.lag_count) * cfg.bin_count * 2 * code_len * cfg.coherent
                * cfg.noncoherent;
    @(negedge clk);
    acq_cfg = cfg;
    acq_cfg.start = 1'b1;
    start_cycle = now;
    @(negedge clk);
    acq_cfg.start = 1'b0;
    repeat (2) @(negedge clk);
    if (!acq_busy || acq_status.rejected) fail({name, ": search not started"});

    // A capture start during the search is rejected
    wait_cycles(50);
    begin
      snap_cfg_t other;
      other = snap_cfg;
      count_before = snap_refused;
      pulse_snap_start(other);
      expect_snap_refused(count_before, {name, ": capture start during a search not refused"});
      if (snap_busy) fail({name, ": capture started during a search"});
    end

    fork
      begin
        @(posedge clk iff acq_done);
        @(negedge clk);
        cycles = search_done - start_cycle;
      end
      if (with_reference) reference_search(cfg);
    join
    @(negedge clk);
    if (!acq_status.done || acq_status.rejected) fail({name, ": status after done"});
    if (!with_reference) begin
      for (int i = 0; i < ACQ_PEAKS; i++) begin
        ref_peak[i] = '{
            acq_status.peak[i].power,
            acq_status.peak[i].lag,
            int'($signed(acq_status.peak[i].bin))
        };
      end
      ref_noise_sum   = acq_status.noise_sum;
      ref_noise_count = acq_status.noise_count;
      if (ref_noise_count != 128 * cfg.lag_count * cfg.bin_count) fail({name, ": noise count"});
    end
    for (int i = 0; i < ACQ_PEAKS; i++) begin
      if (acq_status.peak[i].power != ref_peak[i].power || acq_status.peak[i].lag != ref_peak[i].lag
          || acq_status.peak[i].bin != 8'(ref_peak[i].bin)) begin
        fail($sformatf(
             "%s: peak %0d is %0d at lag %0d bin %0d, expected %0d at lag %0d bin %0d",
             name,
             i,
             acq_status.peak[i].power,
             acq_status.peak[i].lag,
             $signed(
                 acq_status.peak[i].bin
             ),
             ref_peak[i].power,
             ref_peak[i].lag,
             ref_peak[i].bin
             ));
      end
    end
    if (acq_status.noise_sum != ref_noise_sum || acq_status.noise_count != ref_noise_count) begin
      fail($sformatf(
           "%s: noise %0d over %0d, expected %0d over %0d",
           name,
           acq_status.noise_sum,
           acq_status.noise_count,
           ref_noise_sum,
           ref_noise_count
           ));
    end

    // Record
    wait (!acq_busy);
    @(negedge clk);
    if (record_seen.kind != REC_ACQ || record_seen.slot != REC_NO_SLOT
        || record_seen.flags != (cfg.band == BAND_GLO ? 16'h2000 : 16'h0)
        || record_seen.sample_time != snap_status.start_sample[REC_TIME_W-1:0]) begin
      fail({name, ": record header"});
    end
    for (int i = 0; i < ACQ_PEAKS; i++) begin
      if (record_seen.payload[64*i+:32] != 32'(ref_peak[i].power)
          || record_seen.payload[64*i+32+:32] != {16'(ref_peak[i].bin), 16'(ref_peak[i].lag)}) begin
        fail($sformatf("%s: record cell %0d", name, i));
      end
    end
    if (record_seen.payload[256+:32] != 32'(ref_noise_sum)
        || record_seen.payload[288+:32] != 32'(ref_noise_count)
        || record_seen.payload[383:320] != '0) begin
      fail({name, ": record noise words"});
    end

    // Truth: the lag within one half chip and the nearest bin
    begin
      int lag_error;
      lag_error = (int'(acq_status.peak[0].lag) - int'(true_lag)) % (2 * code_len);
      if (lag_error < 0) lag_error += 2 * code_len;
      if (lag_error > code_len) lag_error -= 2 * code_len;
      if (lag_error > 1 || lag_error < -1 || $signed(acq_status.peak[0].bin) != true_bin) begin
        fail($sformatf(
             "%s: strongest cell at lag %0d bin %0d, truth lag %0d bin %0d",
             name,
             acq_status.peak[0].lag,
             $signed(
                 acq_status.peak[0].bin
             ),
             true_lag,
             true_bin
             ));
      end
    end

    $display("%s: %0d passes, %0d cycles of passes, began %0d and done %0d cycles after the start",
             name, int'(cfg.lag_count) * int'(cfg.bin_count), pass_cycles,
             search_begin - start_cycle, cycles);
    // The search begins once six code windows are in, at t + 26 at the earliest, and done
    // follows 139 cycles after the passes.
    if (search_begin < start_cycle + 26 || search_done != search_begin + pass_cycles + 139) begin
      fail($sformatf(
           "%s: search began %0d and ended %0d cycles after the start",
           name,
           search_begin - start_cycle,
           search_done - start_cycle
           ));
    end
    if (engine_load == 0 && search_begin != start_cycle + 26) begin
      fail($sformatf(
           "%s: began %0d cycles after the start with an idle arbiter",
           name,
           search_begin - start_cycle
           ));
    end
    if (cycles - pass_cycles > 300) begin
      fail($sformatf("%s: overhead of %0d cycles", name, cycles - pass_cycles));
    end
    if (cycles > SEARCH_TARGET) begin
      fail($sformatf("%s: %0d cycles, above the target of %0d", name, cycles, SEARCH_TARGET));
    end
  endtask

  // Half-chip lag of the signal at the start of snapshot sample 0
  function automatic int unsigned true_lag(input band_e band, input bit half);
    real t0;
    real x;
    real code_rate;
    int code_len;
    bit [31:0] inc;
    inc = ref_inc(band, half);
    code_len = band == BAND_GLO ? GLO_CODE_LEN : GPS_CODE_LEN;
    code_rate = band == BAND_GLO ? 0.02555 : 0.1023;
    t0 = real'(snap_status.start_sample) / (band == BAND_GLO ? 2.0 : 4.0)
       - real'(snap_status.phase) / real'(inc);
    x = (band == BAND_GLO ? GLO_CODE_START : GPS_CODE_START) + code_rate * t0;
    return int'(longint'($floor(2.0 * x + 0.5)) % (2 * code_len));
  endfunction

  function automatic bit [31:0] spacing_word(input real hertz, input real rate);
    return 32'(longint'($floor(hertz / rate * 4294967296.0 + 0.5)));
  endfunction

  // SEQUENCE
  initial begin
    acq_cfg_t cfg;
    int unsigned lag;
    int unsigned count_before;
    errors = 0;
    rst_n = 1'b0;
    snap_cfg = '0;
    acq_cfg = '0;
    tb_rd_req = 1'b0;
    tb_rd_addr = '0;
    for (int j = 0; j < 32; j++) begin
      ref_cos[j] = round_away(6.0 * $cos(TWO_PI * j / 32.0));
      ref_sin[j] = round_away(6.0 * $sin(TWO_PI * j / 32.0));
    end
    build_codes();
    build_signals();
    wait_cycles(4);
    rst_n = 1'b1;

    // Reset state
    @(negedge clk);
    if (snap_status != '0 || acq_status != '0 || rec_valid) fail("status after reset");

    // Rejected captures
    wait_cycles(2000);
    begin
      snap_cfg_t bad;
      bad = '0;
      bad.length = '0;
      count_before = snap_refused;
      pulse_snap_start(bad);
      expect_snap_refused(count_before, "capture of length 0 not refused");
      bad.length   = 17'd65_537;
      count_before = snap_refused;
      pulse_snap_start(bad);
      expect_snap_refused(count_before, "capture of 65,537 samples not refused");
      if (snap_busy) fail("refused capture started");
    end

`ifdef LMK_ACQ_WRAP
    // Captures after the 16-bit GLONASS block index has wrapped, from an antenna without a
    // signal, so that the start sample needs the extended block count
    while (round_q < 65_536 + 20) wait_cycles(ROUND_CYCLES);
    capture(0, BAND_GLO, 5, 1'b0, 1000, "glonass capture after the wrap");
    capture(3, BAND_GPS, 0, 1'b1, 700, "gps capture after the glonass wrap");
`elsif LMK_ACQ_BUDGET
    // The 2,046 by 41 search over 4 ms, checked for the truth and the cycle count only
    capture(SIGNAL_ANT_GPS, BAND_GPS, 0, 1'b0, 8192, "gps capture");
    lag = true_lag(BAND_GPS, 1'b0);
    cfg = '0;
    cfg.prn = PRN_W'(GPS_PRN);
    cfg.band = BAND_GPS;
    cfg.lag_first = 0;
    cfg.lag_count = 16;
    cfg.bin_first = -16'sd20;
    cfg.bin_count = 41;
    cfg.bin_spacing = spacing_word(500.0, 2.046e6);
    cfg.coherent = 2;
    cfg.noncoherent = 2;
    search(cfg, lag, 2, 1'b0, "budget search");
`else
    // GPS at 2.046 Msps, 4 ms
    capture(SIGNAL_ANT_GPS, BAND_GPS, 0, 1'b0, 8192, "gps capture");
    lag = true_lag(BAND_GPS, 1'b0);
    cfg = '0;
    cfg.prn = PRN_W'(GPS_PRN);
    cfg.band = BAND_GPS;
    cfg.lag_first = 8'(lag / 128);
    cfg.lag_count = 2;
    cfg.bin_first = 16'sd1;
    cfg.bin_count = 3;
    cfg.bin_spacing = spacing_word(500.0, 2.046e6);
    cfg.coherent = 2;
    cfg.noncoherent = 2;

    // Rejected searches: a pass longer than the snapshot, and a zero coherent length
    begin
      acq_cfg_t bad;
      bad = cfg;
      bad.noncoherent = 3;
      count_before = acq_refused;
      pulse_acq_start(bad);
      expect_acq_refused(count_before, "search longer than the snapshot not refused");
      bad = cfg;
      bad.coherent = 0;
      count_before = acq_refused;
      pulse_acq_start(bad);
      expect_acq_refused(count_before, "search of coherent length 0 not refused");
      bad = cfg;
      bad.band = BAND_GLO;
      count_before = acq_refused;
      pulse_acq_start(bad);
      expect_acq_refused(count_before, "search of another band than the snapshot's not refused");
      if (acq_busy) fail("refused search started");
    end
    search(cfg, lag, 2, 1'b1, "gps search");

    // The other two resampler words, captures only
    capture(2, BAND_GLO, 6, 1'b0, 600, "glonass capture at 2.046 Msps");
    capture(3, BAND_GPS, 0, 1'b1, 300, "gps capture at 1.022 Msps");

    // GLONASS channel -3 at 1.022 Msps, 2 ms, with the engine ports idle
    engine_load = 0;
    capture(SIGNAL_ANT_GLO, BAND_GLO, GLO_CHANNEL, 1'b1, 2048, "glonass capture");
    lag = true_lag(BAND_GLO, 1'b1);
    cfg = '0;
    cfg.band = BAND_GLO;
    cfg.lag_first = 8'(lag / 128);
    cfg.lag_count = 1;
    cfg.bin_first = -16'sd3;
    cfg.bin_count = 4;
    cfg.bin_spacing = spacing_word(500.0, 1.022e6);
    cfg.coherent = 1;
    cfg.noncoherent = 2;
    search(cfg, lag, -1, 1'b1, "glonass search");

    // Lost block, then a clean capture from the shifted block count
    lost_block_capture(0, 4000, "glonass capture with a lost block");
    capture(0, BAND_GLO, 2, 1'b1, 500, "glonass capture after the lost block");

`endif

    wait_cycles(20);
    if (errors == 0) begin
      $display("TEST PASSED: %s", TEST_NAME);
    end else begin
      $display("TEST FAILED: %s with %0d errors", TEST_NAME, errors);
    end
    $finish;
  end

endmodule
