// Unit testbench of the tracking loops.
module tb_loop;
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;

  localparam longint unsigned WATCHDOG_DEFAULT = 12_000_000;
  localparam real PI = 3.14159265358979;
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned BUDGET = 400;
  localparam int unsigned DUMP_CYCLES = 73;  // LOOP_DUMP_CYCLES of the specification

  // A run with this many errors has its verdict, and a fault that fails on every cycle would
  // otherwise run to the end of the scenarios and past the test's wall-clock limit.
  localparam int unsigned ERROR_LIMIT = 100;

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED: unit_loop stopped at %0d errors", errors);
      $finish;
    end
  endfunction

  `include "loop/loop_harness.svh"

  `include "loop/loop_model.svh"

  // COMMIT PORT MODEL
  // Each accepted commit is answered after 0 to rsp_delay_max cycles and refused while
  // refuse_count is above zero for its slot.
  typedef struct {
    rate_commit_t    commit;
    longint unsigned cycle;
    time             at;
  } seen_commit_t;

  int unsigned     rsp_delay_max = 0;
  int              refuse_slot = -1;
  int unsigned     refuse_count = 0;
  seen_commit_t    commits             [$];

  function automatic bit refuse_commit(rate_commit_t c);
    if ((int'(c.slot) != refuse_slot) || (refuse_count == 0)) return 1'b0;
    refuse_count--;
    if (model_on) model.refused(c.slot);
    return 1'b1;
  endfunction

  function automatic int unsigned response_delay(bit refused);
    return $urandom_range(rsp_delay_max);
  endfunction

  function automatic void commit_taken(rate_commit_t c);
    seen_commit_t item;
    model_commit(c);
    item.commit = c;
    item.cycle = cycle_count;
    item.at = $time;
    commits.push_back(item);
  endfunction

  always @(posedge clk) begin
    cycle_count++;
    answer_response();
    answer_accept();
  end

  // MONITORS
  int unsigned     transfers = 0;
  int unsigned     drops = 0;
  int unsigned     lost_pulses = 0;
  longint unsigned last_drop_cycle = 0;
  time             last_transfer_at = 0;

  always @(posedge clk) begin
    if (rst_n && dump_take && dump.valid) begin
      transfers++;
      last_transfer_at = $time;
    end
    if (rst_n && overflow) begin
      drops++;
      last_drop_cycle = cycle_count;
    end
    if (rst_n && lock_lost) lost_pulses++;
  end

  // DRIVERS
  task automatic send_burst(input dump_t items[$]);
    foreach (items[i]) begin
      @(negedge clk);
      dump = items[i];
      dump_take = 1'b1;
    end
    @(negedge clk);
    dump = '0;
    dump_take = 1'b0;
  endtask

  task automatic reg_access(input int slot, input int word, input logic write,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic error);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.slot  = SLOT_W'(slot);
    reg_req.word  = 4'(word);
    reg_req.write = write;
    reg_req.wdata = wdata;
    do @(posedge clk); while (!reg_ready);
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.valid) @(posedge clk);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic read(input int slot, input int word, output logic [31:0] rdata);
    logic error;
    reg_access(slot, word, 1'b0, '0, rdata, error);
    if (error) fail($sformatf("read of slot %0d word %0d answered an error", slot, word));
  endtask

  task automatic wait_idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask


  // Wait until n commits have been seen or the cycle limit passes.
  task automatic wait_commits(input int n, input int limit);
    int waited = 0;
    while ((commits.size() < n) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // DUMP BUILDER
  typedef struct {
    int slot;
    int generation;
    band_e band;
    int fdma;
    logic [31:0] epoch;
    int int_len;
    int next_len;
    int profile;
    logic rate_hw;
    logic [31:0] carr_rate;
    logic [31:0] code_rate;
    logic first;
    logic invalid;
    int pe_i, pe_q, pp_i, pp_q, pl_i, pl_q;
  } dump_args_t;

  function automatic dump_t make_dump(input dump_args_t a);
    dump_t d;
    d = '0;
    d.valid = 1'b1;
    d.kind = DUMP_KIND_DUMP;
    d.slot = SLOT_W'(a.slot);
    d.generation = GEN_W'(a.generation);
    d.band = a.band;
    d.epoch = a.epoch;
    d.int_len = LEN_W'(a.int_len);
    d.profile = PROFILE_W'(a.profile);
    d.carr_rate = a.carr_rate;
    d.code_rate = a.code_rate;
    d.flags.first = a.first;
    d.flags.invalid = a.invalid;
    d.setting.rate_hw = a.rate_hw;
    d.setting.fdma = FDMA_W'(a.fdma);
    d.setting.int_len = LEN_W'(a.next_len);
    d.setting.profile = PROFILE_W'(a.profile);
    d.total.e_i = a.pe_i;
    d.total.e_q = a.pe_q;
    d.total.p_i = a.pp_i;
    d.total.p_q = a.pp_q;
    d.total.l_i = a.pl_i;
    d.total.l_q = a.pl_q;
    return d;
  endfunction

  function automatic dump_args_t default_args(input int slot, input int generation);
    dump_args_t a;
    a.slot       = slot;
    a.generation = generation;
    a.band       = BAND_GPS;
    a.fdma       = 0;
    a.epoch      = 32'd1000;
    a.int_len    = 1;
    a.next_len   = 1;
    a.profile    = 0;
    a.rate_hw    = 1'b1;
    a.carr_rate  = 32'd429497;  // 1 kHz at 10 Msps
    a.code_rate  = 32'd439374970;  // 0.1023 chip per sample
    a.first      = 1'b1;
    a.invalid    = 1'b0;
    a.pe_i       = 15000;
    a.pe_q       = 1000;
    a.pp_i       = 30000;
    a.pp_q       = 2000;
    a.pl_i       = 15000;
    a.pl_q       = 1000;
    return a;
  endfunction

  // Two-quadrant prompt angle as the first carrier step, 2^-16 cycle, from real arithmetic
  function automatic int expected_step(input int i, input int q);
    real angle;
    if (i < 0) begin
      i = -i;
      q = -q;
    end
    angle = $atan2(real'(q), real'(i)) / (2.0 * PI);
    return $floor(angle * 65536.0);
  endfunction

  // PROFILES
  // Register values from the worked example of the specification (loop_coeffs.py).
  task automatic set_profiles();
    cfg = '0;
    cfg.profile[0].pll_order = 2'd2;
    cfg.profile[0].fll = 1'b1;
    cfg.profile[0].ambiguity = 1'b0;
    cfg.profile[0].pll_k[0] = 32'd762921;
    cfg.profile[0].pll_k[1] = 32'd942405;
    cfg.profile[0].pll_k[2] = 32'd0;
    cfg.profile[0].fll_k[0] = 32'd64949878;
    cfg.profile[0].fll_k[1] = 32'd0;
    cfg.profile[0].dll_k = 32'd879609;
    cfg.profile[0].lock_threshold = 16'd0;
    cfg.profile[0].loss_time = 16'd0;
    cfg.profile[1].pll_order = 2'd3;
    cfg.profile[1].fll = 1'b1;
    cfg.profile[1].ambiguity = 1'b1;
    cfg.profile[1].pll_k[0] = 32'd4658893;
    cfg.profile[1].pll_k[1] = 32'd11457992;
    cfg.profile[1].pll_k[2] = 32'd101799;
    cfg.profile[1].fll_k[0] = 32'd10687488;
    cfg.profile[1].fll_k[1] = 32'd16888;
    cfg.profile[1].dll_k = 32'd109951;
    cfg.profile[1].lock_threshold = 16'd0;
    cfg.profile[1].loss_time = 16'd0;
    // Lock test: pull-in gains, 35 dB-Hz threshold, 40 ms loss time
    cfg.profile[2] = cfg.profile[0];
    cfg.profile[2].lock_threshold = 16'(35 * 256);
    cfg.profile[2].loss_time = 16'd40;
    // Dynamic profile with the worked loss time. The noiseless plant has no noise floor for
    // C/N0, so the threshold stays at zero and lock means phase lock.
    cfg.profile[3] = cfg.profile[1];
    cfg.profile[3].loss_time = 16'd500;
    // Never in power lock, so the loss timer counts every dump
    cfg.profile[4] = cfg.profile[0];
    cfg.profile[4].lock_threshold = 16'hffff;
    // C/N0 with noise: the worked threshold of 26 dB-Hz
    cfg.profile[5] = cfg.profile[0];
    cfg.profile[5].lock_threshold = 16'd6656;
    // Loss of the signal: the worked threshold and the pull-in profile's LOSS_TIME
    cfg.profile[6] = cfg.profile[5];
    cfg.profile[6].loss_time = 16'd100;
  endtask

  // RESET
  task automatic do_reset();
    rst_n = 1'b0;
    dump = '0;
    dump_take = 1'b0;
    clone = '0;
    reg_req = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TEST: RESET AND FIRST ACCESS
  task automatic test_init();
    logic [31:0] rdata;
    logic error;
    longint unsigned start;
    start = cycle_count;
    if (init_done) fail("init_done high in the cycle after reset");
    // A request from the first cycle out of reset waits for the clear.
    reg_access(3, 1, 1'b0, '0, rdata, error);
    if (!init_done) fail("window answered before init_done");
    if (error || (rdata != 0)) fail($sformatf("C/N0 after reset %0h error %0b", rdata, error));
    if (cycle_count - start < 48) fail("state clear shorter than 48 cycles");
    reg_access(3, 9, 1'b0, '0, rdata, error);
    if (!error) fail("word 9 did not answer an error");
    $display("init: state clear and first window access in %0d cycles", cycle_count - start);
  endtask

  // TEST: FIRST DUMP AND COMMIT FIELDS
  task automatic test_first_dump();
    int count;
    count = commits.size();
    for (int n = 0; n < 12; n++) begin
      dump_args_t a;
      dump_t d;
      a = default_args(n, 1);
      a.band = (n % 3 == 2) ? BAND_GLO : BAND_GPS;
      a.fdma = (n % 14) - 7;
      a.epoch = $urandom;
      a.next_len = $urandom_range(20, 1);
      a.int_len = $urandom_range(20, 1);
      a.carr_rate = $urandom;
      a.code_rate = $urandom;
      a.pp_i = int'($urandom_range(60000)) - 30000;
      a.pp_q = int'($urandom_range(60000)) - 30000;
      a.rate_hw = (n != 5);
      if (!a.rate_hw) begin
        a.pp_i = 30000;
        a.pp_q = 100;
      end
      d = make_dump(a);
      send(d);
      wait_commits(count + 1, 500);
      if (!a.rate_hw) begin
        wait_idle(200);
        if (commits.size() != count) fail("commit for a slot without rate_hw");
        continue;
      end
      if (commits.size() != count + 1) begin
        fail($sformatf("no commit for slot %0d", n));
        continue;
      end
      // An idle unit offers the commit 74 cycles after the transfer.
      if ((commits[count].at - last_transfer_at) != 74 * 10) begin
        fail($sformatf(
             "commit %0d cycles after the dump", (commits[count].at - last_transfer_at) / 10));
      end
      begin
        rate_commit_t c;
        int step;
        int tolerance;
        c = commits[count].commit;
        step = expected_step(a.pp_i, a.pp_q);
        if (c.slot != SLOT_W'(n) || c.generation != 4'd1) fail("commit slot or generation");
        if (c.rate_b.target != a.epoch + 32'(a.next_len)) fail("commit target");
        if (c.rate_a.carr_rate != a.carr_rate) fail("first commit carrier rate");
        if (c.rate_a.code_rate != a.code_rate) fail("first commit code rate");
        if (c.rate_b.code_step != 0) fail("code step not zero");
        // Each of the 16 iterations truncates by up to one unit, which the vector's length scales.
        tolerance = 2 +
            int'(16.0 * 65536.0 / (2.0 * PI * $sqrt(real'(a.pp_i) ** 2 + real'(a.pp_q) ** 2)));
        if ((int'(c.rate_b.carr_step) - step > tolerance) || (step - int'(c.rate_b.carr_step) > tolerance)) begin
          fail($sformatf("first step %0d, prompt angle gives %0d", c.rate_b.carr_step, step));
        end
      end
      count = commits.size();
    end
    begin
      logic [31:0] rdata;
      read(5, 2, rdata);
      if (rdata == 0) fail("software slot shows no PLL discriminator");
      read(5, 1, rdata);
      if (rdata != 0) fail("C/N0 of an initializing dump is not zero");
    end
    $display("first dumps: commit fields checked on 11 slots, none for the software slot");
  endtask

  // TEST: GENERATIONS
  task automatic test_generations();
    dump_args_t a;
    int base;
    logic [31:0] rdata;
    a = default_args(10, 3);
    a.pp_i = 20000;
    a.pp_q = 9000;
    base = commits.size();
    send(make_dump(a));
    wait_commits(base + 1, 500);
    a.generation = 2;
    a.first = 1'b0;
    a.epoch += 1;
    send(make_dump(a));
    wait_idle(300);
    if (commits.size() != base + 1) fail("old-generation dump produced a commit");
    a.generation = 3;
    a.epoch += 1;
    send(make_dump(a));
    wait_commits(base + 2, 500);
    if (commits.size() != base + 2) fail("no commit for the current generation");
    else if (commits[base+1].commit.rate_b.carr_step != 0) begin
      fail("second dump of a generation did not hold its step, so the old dump reset the slot");
    end
    a.generation = 4;
    a.first = 1'b1;
    a.epoch += 1;
    send(make_dump(a));
    wait_commits(base + 3, 500);
    if (commits.size() != base + 3) fail("no commit for a new generation");
    else begin
      if (commits[base+2].commit.generation != 4'd4) fail("new generation not carried");
      if (commits[base+2].commit.rate_b.carr_step == 0) fail("new generation did not restart");
    end
    // A status dump empties the slot.
    begin
      dump_t d;
      d = '0;
      d.valid = 1'b1;
      d.kind = DUMP_KIND_STATUS;
      d.status = STATUS_DISABLED;
      d.slot = 10;
      d.generation = 4;
      send(d);
    end
    wait_idle(200);
    read(10, 0, rdata);
    if (rdata[5:4] != 2'd0) fail("status dump did not empty the slot");
    if (commits.size() != base + 3) fail("status dump produced a commit");
    $display("generations: old dump discarded, new generation restarted, status emptied the slot");
  endtask

  // TEST: REFUSED COMMITS
  task automatic test_refused();
    dump_args_t a;
    int base;
    logic [31:0] rdata;
    logic error;
    a = default_args(20, 1);
    refuse_slot = 20;
    refuse_count = 3;
    rsp_delay_max = 3;
    base = commits.size();
    for (int n = 0; n < 4; n++) begin
      send(make_dump(a));
      a.first = 1'b0;
      a.epoch += 1;
      wait_commits(base + n + 1, 500);
    end
    wait_idle(20);
    read(20, 7, rdata);
    if (rdata != 3) fail($sformatf("refused count %0d, 3 refused", rdata));
    read(21, 7, rdata);
    if (rdata != 0) fail("refused count on another slot");
    reg_access(20, 7, 1'b1, 32'h0, rdata, error);
    model.state[20].refused = 0;
    if (error || (rdata != 0)) fail("write of LOOP_REFUSED answered data or an error");
    read(20, 7, rdata);
    if (rdata != 0) fail("refused count not cleared by a write");
    refuse_slot   = -1;
    rsp_delay_max = 0;
    $display("refused: 3 refusals counted and cleared");
  endtask

  // TEST: SPLIT-BIT COMBINING
  // Partial and remainder with and without a sign flip between them. The window shows the first
  // dump's prompt angle, C/N0 and DLL discriminator, which follow from the combined values. The
  // pieces differ in phase, so a sum where a difference belongs changes the angle.
  task automatic test_split_bit();
    int first_p [2] = '{12000, 3000};
    int first_e [2] = '{6000, 1500};
    int first_l [2] = '{3000, 700};
    int second_p[2] = '{8000, -4000};
    int second_e[2] = '{4000, -3000};
    int second_l[2] = '{2500, 1500};
    for (int flip = 0; flip < 2; flip++) begin
      dump_args_t a;
      dump_t d;
      int sign;
      int comb_p[2];
      int comb_e[2];
      int comb_l[2];
      logic [31:0] rdata;
      real angle;
      real power_e;
      real power_l;
      real expected_dll;
      sign = flip ? -1 : 1;
      a = default_args(44, 7 + flip);
      a.int_len = 10;
      a.pp_i = first_p[0] + sign * second_p[0];
      a.pp_q = first_p[1] + sign * second_p[1];
      a.pe_i = first_e[0] + sign * second_e[0];
      a.pe_q = first_e[1] + sign * second_e[1];
      a.pl_i = first_l[0] + sign * second_l[0];
      a.pl_q = first_l[1] + sign * second_l[1];
      d = make_dump(a);
      d.flags.partial_valid = 1'b1;
      d.partial.p_i = first_p[0];
      d.partial.p_q = first_p[1];
      d.partial.e_i = first_e[0];
      d.partial.e_q = first_e[1];
      d.partial.l_i = first_l[0];
      d.partial.l_q = first_l[1];
      send(d);
      wait_idle(150);
      // Rectified pieces add coherently whatever the flip.
      for (int c = 0; c < 2; c++) begin
        comb_p[c] = first_p[c] + second_p[c];
        comb_e[c] = first_e[c] + second_e[c];
        comb_l[c] = first_l[c] + second_l[c];
      end
      angle = $atan2(real'(comb_p[1]), real'(comb_p[0])) / (2.0 * PI) * 1048576.0;
      read(44, 2, rdata);
      if ((real'($signed(rdata)) - angle > 12.0) || (angle - real'($signed(rdata)) > 12.0)) begin
        fail($sformatf(
             "split-bit PLL discriminator %0d, combined prompt gives %0.1f", $signed(rdata), angle
             ));
      end
      read(44, 1, rdata);
      if (rdata != 0) fail($sformatf("split-bit C/N0 %0d on an initializing dump", rdata));
      power_e = real'(comb_e[0]) ** 2 + real'(comb_e[1]) ** 2;
      power_l = real'(comb_l[0]) ** 2 + real'(comb_l[1]) ** 2;
      expected_dll = 32768.0 * (power_e - power_l) / (power_e + power_l);
      read(44, 4, rdata);
      if ((real'($signed(
              rdata
          )) - expected_dll > 64.0) || (expected_dll - real'($signed(
              rdata
          )) > 64.0)) begin
        fail($sformatf(
             "split-bit DLL discriminator %0d, combined taps give %0.1f",
             $signed(
                 rdata
             ),
             expected_dll
             ));
      end
    end
    $display("split-bit: partial and remainder combined with and without a sign flip");
  endtask

  // TEST: FILTER ARITHMETIC
  // Three dumps of one slot on the dynamic profile. The second and third commits follow from
  // the discriminators that the window shows, through the filter rules of the specification.
  longint filter_freq;  // F and A of the GPS slot after its third dump
  longint filter_accel;
  longint filter_freq_glo;  // F of the GLONASS slot (k = +7)

  function automatic longint aid_ratio(input band_e band, input int fdma);
    if (band == BAND_GPS) return 713968589;
    return longint'($floor(1099511627776.0 * 0.511 / (1602.0 + 0.5625 * fdma) + 0.5));
  endfunction

  task automatic test_filter(input int slot, input band_e band, input int fdma, input int next_len);
    dump_args_t a;
    int base;
    int b;
    int angles[3] = '{300, -900, 1500};  // prompt angles, 2^-20 cycle
    logic [31:0] pll;
    logic [31:0] fll;
    logic [31:0] dll;
    longint dll_seen[3];
    longint e_u;
    longint d_f;
    longint d_d;
    longint kd;
    longint accel;
    longint freq;
    longint rate;
    longint step;
    longint code;
    longint frac;
    longint samples;
    longint phase;
    longint remainder;
    longint integral;
    longint aid;
    longint first_step;
    real expected_fll;
    rate_commit_t c;
    b = (band == BAND_GLO);
    a = default_args(slot, 7);
    a.band = band;
    a.fdma = fdma;
    a.profile = 1;
    a.int_len = 5;
    a.next_len = next_len;
    a.carr_rate = 32'd2000000;
    a.code_rate = 32'd439374970;
    a.pe_i = 9000;
    a.pe_q = 0;
    a.pl_i = 7000;
    a.pl_q = 0;
    base = commits.size();
    for (int n = 0; n < 3; n++) begin
      real phi;
      phi = 2.0 * PI * real'(angles[n]) / 1048576.0;
      a.pp_i = $rtoi(25000.0 * $cos(phi));
      a.pp_q = $rtoi(25000.0 * $sin(phi));
      a.first = (n == 0);
      send(make_dump(a));
      a.epoch += 5;
      wait_commits(base + n + 1, 500);
      wait_idle(4);
      read(slot, 4, dll);
      dll_seen[n] = longint'($signed(dll));
    end
    if (commits.size() != base + 3) begin
      fail($sformatf("filter test: %0d commits for 3 dumps", commits.size() - base));
      return;
    end
    read(slot, 2, pll);
    read(slot, 3, fll);
    e_u = longint'($signed(pll));
    d_f = longint'($signed(fll));
    d_d = dll_seen[2];
    first_step = longint'(commits[base].commit.rate_b.carr_step);
    // Discriminators against real arithmetic
    if ((e_u - angles[2] > 12) || (angles[2] - e_u > 12))
      fail($sformatf("PLL discriminator %0d", e_u));
    expected_fll = real'(angles[2] - angles[1]) + 16.0 * real'(first_step);
    if ((real'(d_f) - expected_fll > 24.0) || (expected_fll - real'(d_f) > 24.0)) begin
      fail($sformatf("FLL discriminator %0d, expected %0.1f", d_f, expected_fll));
    end
    if ((real'(d_d) - 32768.0 * (81.0 - 49.0) / 130.0 > 64.0) || (32768.0 * (81.0 - 49.0) / 130.0 - real'(d_d) > 64.0)) begin
      fail($sformatf("DLL discriminator %0d", d_d));
    end
    kd = longint'(cfg.profile[1].dll_k);
    aid = aid_ratio(band, fdma);
    samples = 10000 * next_len * (1 + b);

    // Second dump: no carrier change, the DLL with its integrator and the code step
    integral = (kd * dll_seen[1]) >>> (18 + b);
    code = (longint'(a.code_rate) <<< 16) + ((kd * dll_seen[1]) >>> (8 + b)) + integral;
    frac = code & 65535;
    phase = frac * samples;
    step = phase >>> 33;
    remainder = phase & ((64'd1 << 33) - 1);
    c = commits[base+1].commit;
    if (c.rate_b.carr_step != 0) fail("second dump stepped the carrier");
    if (c.rate_a.carr_rate != a.carr_rate) fail("second dump moved the carrier rate");
    if (c.rate_a.code_rate != 32'(code >>> 16))
      fail($sformatf("second code rate %0d, expected %0d", c.rate_a.code_rate, code >>> 16));
    if (c.rate_b.code_step != 16'(step))
      fail($sformatf("second code step %0d, expected %0d", c.rate_b.code_step, step));

    // Third dump: A is per ms, so F moves by five times A
    accel = ((longint'(cfg.profile[1].pll_k[2]) * e_u) >>> 16) + ((longint'(cfg.profile[1].fll_k[1]) * d_f) >>> 16);
    freq = (longint'(a.carr_rate) <<< (16 + b)) + ((longint'(cfg.profile[1].pll_k[1]) * e_u) >>> 16)
         + ((longint'(cfg.profile[1].fll_k[0]) * d_f) >>> 16) + 5 * accel;
    rate = freq >>> (16 + b);
    step = (longint'(cfg.profile[1].pll_k[0]) * e_u) >>> 28;
    integral += (kd * d_d) >>> (18 + b);
    code = (longint'(a.code_rate) <<< 16) + ((aid * (rate - longint'(a.carr_rate))) >>> 24)
         + ((kd * d_d) >>> (8 + b)) + integral;
    frac = code & 65535;
    phase = remainder + frac * samples;
    c = commits[base+2].commit;
    if (c.rate_b.carr_step != 16'(step))
      fail($sformatf("filter step %0d, expected %0d", c.rate_b.carr_step, step));
    if (c.rate_a.carr_rate != 32'(rate))
      fail($sformatf("filter carrier rate %0d, expected %0d", c.rate_a.carr_rate, rate));
    if (c.rate_a.code_rate != 32'(code >>> 16))
      fail($sformatf("filter code rate %0d, expected %0d", c.rate_a.code_rate, code >>> 16));
    if (c.rate_b.code_step != 16'(phase >>> 33))
      fail($sformatf("filter code step %0d, expected %0d", c.rate_b.code_step, phase >>> 33));
    if (band == BAND_GPS) begin
      filter_freq  = freq;
      filter_accel = accel;
    end else begin
      filter_freq_glo = freq;
    end
    $display("filter %s k=%0d: second and third commits match the filter rules (code steps %0d and %0d, step %0d, rate %0d, code rate %0d)",
             band.name(), fdma, commits[base+1].commit.rate_b.code_step, phase >>> 33, step, rate,
             code >>> 16);
  endtask

  // TEST: 48 SLOTS AT 1 MS
  task automatic test_budget();
    int unsigned worst = 0;
    int unsigned peak = 0;
    longint unsigned total = 0;
    int unsigned measured = 0;
    for (int ms = 0; ms < 4; ms++) begin
      dump_t burst[$];
      int base;
      int hw_count;
      longint unsigned start;
      longint unsigned previous;
      hw_count = 0;
      burst = {};
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        dump_args_t a;
        a = default_args(slot, 6);
        a.epoch = 32'd5000 + 32'(ms);
        a.first = (ms == 0);
        a.rate_hw = (ms < 2) || (slot % 4 != 3);
        a.pp_i = 25000 + slot * 10;
        a.pp_q = 500 - slot * 20;
        hw_count += a.rate_hw;
        burst.push_back(make_dump(a));
      end
      if (ms == 3) begin
        ready_percent = 50;
        rsp_delay_max = 3;
      end
      base  = commits.size();
      start = cycle_count + 1;
      fork
        send_burst(burst);
        begin
          for (int k = 0; k < 200; k++) begin
            @(posedge clk);
            if (dut.u_queue.count_q > peak) peak = dut.u_queue.count_q;
          end
        end
      join
      wait_commits(base + hw_count, NUM_SLOT * BUDGET);
      if (commits.size() != base + hw_count) begin
        fail($sformatf(
             "ms %0d: %0d commits for %0d hardware slots", ms, commits.size() - base, hw_count));
        continue;
      end
      previous = start;
      for (int k = base; k < commits.size(); k++) begin
        rate_commit_t c;
        int unsigned  gap;
        c = commits[k].commit;
        if ((ms >= 2) && (c.slot % 4 == 3)) fail("commit for a software slot");
        if (c.rate_b.target != 32'd5001 + 32'(ms)) fail("target in the budget run");
        // Hardware slots only: a software slot between two commits adds its own dump time.
        gap = int'(commits[k].cycle - previous);
        if ((k > base) && (ms < 2) && (gap > worst)) worst = gap;
        if ((k > base) && (ms < 2) && (gap != DUMP_CYCLES)) begin
          fail($sformatf("ms %0d: %0d cycles between commits, LOOP_DUMP_CYCLES is %0d", ms, gap,
                         DUMP_CYCLES));
        end
        previous = commits[k].cycle;
      end
      total += commits[commits.size()-1].cycle - start;
      measured += NUM_SLOT;
      ready_percent = 100;
      rsp_delay_max = 0;
    end
    if (worst > BUDGET) fail($sformatf("%0d cycles per dump, budget %0d", worst, BUDGET));
    if (drops != 0) fail("dumps dropped within the budget");
    $display(
        "budget: 48 slots at 1 ms, worst %0d cycles per dump, mean %0d (with commit backpressure), queue peak %0d",
        worst, total / measured, peak);
  endtask

  // TEST: LOCK DETECTORS, LOSS TIMER AND LOCK_LOST
  // A strong prompt locks, a weak one with a wide phase swing loses lock, and the words follow
  // the model after every dump. The loss rules are also checked from the words alone: the timer
  // adds the length of every dump without lock, and the lost flag, the sticky bit and one
  // lock_lost pulse come on the dump at which it reaches LOSS_TIME (40 ms in profile 2).
  task automatic test_lock();
    dump_args_t a;
    logic [31:0] words[8];
    logic [31:0] previous;
    logic [31:0] rdata;
    logic [31:0] status;
    logic write_error;
    int base;
    int pulses_before;
    int model_pulses;
    int lost_after;
    bit locked;
    localparam int STRONG_DUMPS = 35;
    localparam int WEAK_DUMPS = 120;
    lost_after = 0;
    a = default_args(30, 7);
    a.profile = 2;
    a.epoch = 32'd9000;
    base = commits.size();
    pulses_before = lost_pulses;
    model_pulses = model.lock_lost_pulses;

    // Strong prompt
    // The prompt's length and its quadrature part vary, which the estimator sees as noise.
    for (int n = 0; n < STRONG_DUMPS; n++) begin
      a.pp_i = 3000 + ((n * 37) % 61) - 30;
      a.pp_q = (n % 2) ? 150 : -150;
      send(make_dump(a));
      a.first = 1'b0;
      a.epoch += 1;
      wait_commits(base + n + 1, 500);
      if (commits.size() != base + n + 1) fail("lock test dump without a commit");
      wait_idle(4);
      check_words(30, $sformatf("strong dump %0d", n), words);
    end
    if (words[0][2:0] != 3'b011) fail($sformatf("strong prompt lock status %0b", words[0][3:0]));
    $display("lock: strong prompt locked, C/N0 %0.2f dB-Hz", real'(words[1]) / 256.0);

    // Weak prompt until the loss time has passed
    previous = words[0];
    for (int n = 0; n < WEAK_DUMPS; n++) begin
      a.pp_i = 200 + (n % 5);
      a.pp_q = (n % 2) ? 180 : -180;
      send(make_dump(a));
      a.epoch += 1;
      wait_commits(base + STRONG_DUMPS + n + 1, 500);
      wait_idle(4);
      check_words(30, $sformatf("weak dump %0d", n), words);
      status = words[0];
      locked = status[0] && status[1];
      if (locked && (status[31:16] != 0 || status[2])) fail($sformatf("weak dump %0d: locked with timer %0d", n, status[31:16]));
      if (!locked && status[31:16] != previous[31:16] + 1)
        fail($sformatf("weak dump %0d: timer %0d after %0d", n, status[31:16], previous[31:16]));
      if (!locked && status[2] != (previous[2] || status[31:16] >= 40))
        fail($sformatf("weak dump %0d: lost %0b with timer %0d", n, status[2], status[31:16]));
      if (status[2] && lost_pulses != pulses_before + 1) fail("lock loss without one lock_lost pulse");
      if (!status[2] && (lost_pulses != pulses_before)) fail("lock_lost pulse before the loss time");
      if (status[2] && (lost_after == 0)) lost_after = n + 1;
      previous = status;
    end
    if (lost_pulses != pulses_before + 1)
      fail($sformatf("%0d lock_lost pulses", lost_pulses - pulses_before));
    if (model.lock_lost_pulses != model_pulses + 1)
      fail($sformatf("the model pulses %0d times", model.lock_lost_pulses - model_pulses));
    if (!status[3]) fail("sticky LOST not set");
    reg_access(30, 0, 1'b1, 32'h8, rdata, write_error);
    model.state[30].lost_sticky = 1'b0;
    if (write_error) fail("write of LOOP_LOCK answered an error");
    read(30, 0, status);
    if (status[3]) fail("sticky LOST not cleared by a write of 1");
    if (!status[2]) fail("lost flag cleared by the sticky clear");
    if (commits.size() != base + STRONG_DUMPS + WEAK_DUMPS) fail("slot stopped committing while unlocked");

    // Strong again
    for (int n = 0; n < 40; n++) begin
      a.pp_i = 3000 + ((n * 37) % 61) - 30;
      a.pp_q = (n % 2) ? 150 : -150;
      send(make_dump(a));
      a.epoch += 1;
      wait_commits(base + STRONG_DUMPS + WEAK_DUMPS + n + 1, 500);
      wait_idle(4);
      check_words(30, $sformatf("strong again dump %0d", n), words);
    end
    if (words[0][2:0] != 3'b011) fail($sformatf("relock status %0b", words[0][2:0]));
    if (lost_pulses != pulses_before + 1) fail("lock_lost pulsed again");
    $display(
        "lock: lost after %0d ms of weak prompt (LOSS_TIME 40 ms), one pulse, sticky cleared, relocked",
        lost_after);
  endtask

  // TEST: C/N0 WITH NOISE
  // An open-loop prompt of known C/N0 with a phase error of 0.2 rad rms that varies as a sine over
  // 200 dumps, as a loop's error does. The mean reading must lie within 2 dB of the C/N0 that set
  // the noise, and both lock flags must hold on 90 % of the dumps at the worked threshold from
  // 35 dB-Hz. Noise alone must read at least 2 dB below the threshold on average. Every dump's
  // words must equal the model's. The prompt grows with the length as a correlator's does, so the
  // normalization shift changes between cases and within them.
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  task automatic test_cn0_noise();
    localparam int DUMPS = 1000;
    localparam int SETTLE = 40;
    localparam real THRESHOLD_DB = 26.0;
    int lengths[4] = '{1, 5, 10, 20};
    int levels[7] = '{25, 30, 35, 40, 45, 50, 0};  // 0 for noise alone
    int generation;
    // The budget test left the slot at generation 6, so each case starts a newer one.
    generation = 7;
    for (int li = 0; li < 4; li++) begin
      for (int ci = 0; ci < 7; ci++) begin
        dump_args_t a;
        logic [31:0] rdata;
        logic [31:0] status;
        logic [31:0] words[8];
        int base;
        int len;
        int readings;
        int power_locked;
        int phase_locked;
        real seconds;
        real amplitude;
        real sigma;
        real sum_db;
        real mean_db;
        real start_phase;
        len = lengths[li];
        seconds = real'(len) * 1.0e-3;
        a = default_args(20, generation % 16);
        generation++;
        a.profile = 5;
        a.int_len = len;
        a.next_len = len;
        a.epoch = 32'd50000;
        amplitude = 20000.0 * real'(len);
        if (levels[ci] > 0) begin
          sigma = amplitude / $sqrt(2.0 * (10.0 ** (real'(levels[ci]) / 10.0)) * seconds);
        end else begin
          sigma = amplitude / 4.0;
          amplitude = 0.0;
        end
        start_phase = 2.0 * PI * real'($urandom_range(999)) / 1000.0;
        base = commits.size();
        readings = 0;
        power_locked = 0;
        phase_locked = 0;
        sum_db = 0.0;
        for (int n = 0; n < DUMPS; n++) begin
          real phase;
          phase  = 0.2 * $sqrt(2.0) * $sin(start_phase + 2.0 * PI * real'(n) / 200.0);
          a.pp_i = int'(amplitude * $cos(phase) + sigma * gauss());
          a.pp_q = int'(amplitude * $sin(phase) + sigma * gauss());
          a.first = (n == 0);
          send(make_dump(a));
          a.epoch += len;
          wait_commits(base + n + 1, 500);
          if (commits.size() != base + n + 1) begin
            fail($sformatf("noise test dump %0d without a commit", n));
          end
          wait_idle(4);
          check_words(20, $sformatf("C/N0 %0d dB-Hz at %0d ms, dump %0d", levels[ci], len, n), words);
          rdata = words[1];
          status = words[0];
          if (n >= SETTLE) begin
            sum_db += real'(rdata) / 256.0;
            power_locked += status[1];
            phase_locked += status[0];
            readings++;
          end
        end
        mean_db = sum_db / real'(readings);
        if (levels[ci] == 0) begin
          if (mean_db > THRESHOLD_DB - 2.0) begin
            fail($sformatf("noise alone at %0d ms reads %0.2f dB-Hz on average, less than 2 dB below %0.0f",
                           len, mean_db, THRESHOLD_DB));
          end
        end else if ((mean_db - real'(levels[ci]) > 2.0) || (real'(levels[ci]) - mean_db > 2.0)) begin
          fail($sformatf("C/N0 %0d dB-Hz at %0d ms reads %0.2f on average", levels[ci], len,
                         mean_db));
        end
        if (levels[ci] >= 35 && power_locked * 10 < readings * 9) begin
          fail($sformatf("C/N0 %0d dB-Hz at %0d ms: power lock on %0d of %0d dumps", levels[ci],
                         len, power_locked, readings));
        end
        if (levels[ci] >= 35 && phase_locked * 10 < readings * 9) begin
          fail($sformatf("C/N0 %0d dB-Hz at %0d ms: phase lock on %0d of %0d dumps", levels[ci],
                         len, phase_locked, readings));
        end
        $display("C/N0 noise %0d ms, %0d dB-Hz: mean reading %0.2f, %s", len, levels[ci], mean_db,
                 $sformatf("power lock %0d/%0d, phase lock %0d/%0d", power_locked, readings,
                           phase_locked, readings));
      end
    end
  endtask

  // STIMULUS OF KNOWN C/N0
  // The prompt's amplitude grows by 20000 per ms of integration, and the noise in each component
  // follows from the C/N0 in dB-Hz.
  function automatic real sigma_for(input int len, input real cn0);
    return 20000.0 * real'(len) / $sqrt(2.0 * (10.0 ** (cn0 / 10.0)) * real'(len) * 1.0e-3);
  endfunction

  function automatic void set_prompt(ref dump_args_t a, input real amplitude, input real sigma,
                                     input real phase);
    a.pp_i = int'(amplitude * $cos(phase) + sigma * gauss());
    a.pp_q = int'(amplitude * $sin(phase) + sigma * gauss());
  endfunction

  // One dump of a hardware slot, its commit and its words against the model
  task automatic feed(input dump_args_t a, input string where, output logic [31:0] words[8]);
    int base;
    base = commits.size();
    send(make_dump(a));
    wait_commits(base + 1, 1000);
    if (commits.size() != base + 1) fail($sformatf("%s: no commit", where));
    wait_idle(4);
    check_words(a.slot, where, words);
  endtask

  // A status dump of the slot's own generation leaves it EMPTY, so that a later test may start it
  // with any generation.
  task automatic empty_slot(input int slot, input int generation);
    dump_t d;
    d = '0;
    d.valid = 1'b1;
    d.kind = DUMP_KIND_STATUS;
    d.status = STATUS_DISABLED;
    d.slot = SLOT_W'(slot);
    d.generation = GEN_W'(generation);
    send(d);
    wait_idle(DUMP_CYCLES + 20);
  endtask

  // TEST: LOSS OF THE SIGNAL
  // A slot holds a signal of known C/N0 with the noise test's phase error for 100 dumps, and then
  // the signal goes and the noise stays. At every length and from every held C/N0, each lock flag
  // must clear by the dump that ends 100 ms plus two dumps after the loss, the slot must not count
  // as locked on any later dump, and the lost flag must be set by LOSS_TIME (100 ms in profile 6)
  // plus that. Noise alone may set a single flag again, because at 8 ms and more phase lock is the
  // decision of one dump, so a flag set again after it cleared is counted and shown, not failed.
  task automatic test_loss();
    localparam int HELD = 100;
    localparam int LOSS_TIME = 100;
    int lengths[4] = '{1, 5, 10, 20};
    int levels[6] = '{25, 30, 35, 40, 45, 50};
    int generation;
    int worst_clear[4];
    int worst_lost[4];
    // The budget test left the slot at generation 6, so each case starts a newer one.
    generation = 7;
    for (int li = 0; li < 4; li++) begin
      worst_clear[li] = 0;
      worst_lost[li] = 0;
      for (int ci = 0; ci < 6; ci++) begin
        dump_args_t a;
        logic [31:0] words[8];
        int len;
        int bound;
        int phase_clear;  // ms from the loss to the first dump with the flag clear
        int power_clear;
        int again;  // dumps that set a flag again after it cleared
        int lost_ms;
        int after;
        bit locked_at_loss;
        bit lost_at_loss;
        real amplitude;
        real sigma;
        real start_phase;
        string where;
        len = lengths[li];
        bound = 100 + 2 * len;
        amplitude = 20000.0 * real'(len);
        sigma = sigma_for(len, real'(levels[ci]));
        start_phase = 2.0 * PI * real'($urandom_range(999)) / 1000.0;
        a = default_args(22, generation % 16);
        generation++;
        a.profile = 6;
        a.int_len = len;
        a.next_len = len;
        a.epoch = 32'd60000;
        for (int n = 0; n < HELD; n++) begin
          set_prompt(a, amplitude, sigma, 0.2 * $sqrt(2.0) * $sin(start_phase + 2.0 * PI * real'(n) / 200.0));
          a.first = (n == 0);
          feed(a, $sformatf("loss test %0d ms %0d dB-Hz, dump %0d before the loss", len, levels[ci], n), words);
          a.epoch += len;
        end
        locked_at_loss = words[0][0] && words[0][1];
        lost_at_loss = words[0][2];
        phase_clear = words[0][0] ? -1 : 0;
        power_clear = words[0][1] ? -1 : 0;
        again = 0;
        lost_ms = lost_at_loss ? 0 : -1;
        after = (LOSS_TIME + bound) / len + 3;
        for (int k = 1; k <= after; k++) begin
          set_prompt(a, 0.0, sigma, 0.0);
          where = $sformatf("loss test %0d ms %0d dB-Hz, dump %0d after the loss", len, levels[ci], k);
          feed(a, where, words);
          a.epoch += len;
          if ((words[0][0] && phase_clear >= 0) || (words[0][1] && power_clear >= 0)) again++;
          if (!words[0][0] && phase_clear < 0) phase_clear = k * len;
          if (!words[0][1] && power_clear < 0) power_clear = k * len;
          if (words[0][0] && words[0][1] && k * len >= bound)
            fail($sformatf("%s: locked again %0d ms after the loss", where, k * len));
          if (words[0][2] && lost_ms < 0) lost_ms = k * len;
        end
        if (phase_clear < 0 || phase_clear > bound || power_clear < 0 || power_clear > bound) begin
          fail($sformatf("loss test %0d ms %0d dB-Hz: phase lock clear %0d ms and power lock %0d ms after the loss, bound %0d ms",
                         len, levels[ci], phase_clear, power_clear, bound));
        end
        if (lost_ms < 0 || lost_ms > LOSS_TIME + bound) begin
          fail($sformatf("loss test %0d ms %0d dB-Hz: lost flag %0d ms after the loss, bound %0d ms", len,
                         levels[ci], lost_ms, LOSS_TIME + bound));
        end
        if (phase_clear > worst_clear[li]) worst_clear[li] = phase_clear;
        if (power_clear > worst_clear[li]) worst_clear[li] = power_clear;
        if (lost_ms > worst_lost[li]) worst_lost[li] = lost_ms;
        $display("loss %0d ms from %0d dB-Hz (locked %0b, lost %0b at the loss): phase lock clear at %0d ms, power lock at %0d ms, lost flag at %0d ms (bounds %0d and %0d ms), %0d dumps set a flag again",
                 len, levels[ci], locked_at_loss, lost_at_loss, phase_clear, power_clear, lost_ms, bound,
                 LOSS_TIME + bound, again);
      end
      $display("loss %0d ms: both flags clear within %0d ms and the lost flag within %0d ms of the loss, from 25 to 50 dB-Hz",
               lengths[li], worst_clear[li], worst_lost[li]);
    end
    empty_slot(22, (generation - 1) % 16);
  endtask

  // TEST: C/N0 AFTER A RESTART OF THE ESTIMATOR
  // The reading must come within 2 dB of the truth within 40 dumps of phase lock after the first
  // carrier step, a length change and a clone, at every length. The initializing and PRIME dumps
  // see the phase from before the first step (0.3 cycle), and after it the phase follows the noise
  // test's error. Each case runs twelve times and the mean of the readings 40 to 44 dumps after phase
  // lock is taken, which the words give and the model must match.
  task automatic restart_run(inout dump_args_t a, input int level, input int before_step,
                             input string where, output real reading, output int lock_after,
                             output int settle);
    localparam int LATEST = 60;  // dumps in which phase lock must come
    logic [31:0] words[8];
    real amplitude;
    real sigma;
    real start_phase;
    real sum;
    int count;
    int in_a_row;
    amplitude = 20000.0 * real'(a.int_len);
    sigma = sigma_for(a.int_len, real'(level));
    start_phase = 2.0 * PI * real'($urandom_range(999)) / 1000.0;
    lock_after = -1;
    settle = -1;
    in_a_row = 0;
    sum = 0.0;
    count = 0;
    for (int n = 0; count < 5 && (lock_after >= 0 || n < LATEST); n++) begin
      real phase;
      phase = 0.2 * $sqrt(2.0) * $sin(start_phase + 2.0 * PI * real'(n) / 200.0);
      if (n < before_step) phase += 2.0 * PI * 0.3;
      set_prompt(a, amplitude, sigma, phase);
      feed(a, $sformatf("%s, dump %0d", where, n), words);
      a.first = 1'b0;
      a.epoch += a.int_len;
      if (lock_after < 0 && words[0][0]) lock_after = n;
      // First run of three single readings within 2 dB, as the top-level test takes it
      if (lock_after >= 0 && settle < 0) begin
        real error;
        error = real'(words[1]) / 256.0 - real'(level);
        in_a_row = (error <= 2.0 && error >= -2.0) ? in_a_row + 1 : 0;
        if (in_a_row == 3) settle = n - lock_after;
      end
      if (lock_after >= 0 && n >= lock_after + 40) begin
        sum += real'(words[1]) / 256.0;
        count++;
      end
    end
    reading = (count > 0) ? sum / real'(count) : 0.0;
    if (lock_after < 0) fail($sformatf("%s: no phase lock in %0d dumps", where, LATEST));
    else $display("%s: phase lock on dump %0d, reading %0.2f 40 dumps later", where, lock_after, reading);
  endtask

  task automatic test_cn0_restart();
    localparam int RUNS = 12;
    int lengths[4] = '{1, 5, 10, 20};
    int levels[2] = '{35, 45};
    int generation;
    generation = 7;
    for (int kind = 0; kind < 3; kind++) begin
      for (int li = 0; li < 4; li++) begin
        for (int ci = 0; ci < 2; ci++) begin
          real mean;
          int latest_lock;
          int late;
          string name;
          mean = 0.0;
          latest_lock = 0;
          late = 0;
          name = (kind == 0) ? "first step" : (kind == 1) ? "length change" : "clone";
          for (int run = 0; run < RUNS; run++) begin
            dump_args_t a;
            logic [31:0] words[8];
            real reading;
            int lock_after;
            int settle;
            string where;
            int len;
            len = lengths[li];
            where = $sformatf("C/N0 after a %s, %0d ms, %0d dB-Hz, run %0d", name, len, levels[ci], run);
            a = default_args(23, generation % 16);
            generation++;
            a.profile = 5;
            a.epoch = 32'd70000;
            if (kind == 1) begin
              // From 1 ms to the length, or from 20 ms to 1 ms for the 1 ms case
              int from_len;
              real sigma;
              from_len = (len == 1) ? 20 : 1;
              sigma = sigma_for(from_len, real'(levels[ci]));
              a.int_len = from_len;
              a.next_len = from_len;
              for (int n = 0; n < 60; n++) begin
                set_prompt(a, 20000.0 * real'(from_len), sigma, 0.1 * $sin(2.0 * PI * real'(n) / 200.0));
                a.first = (n == 0);
                if (n == 59) a.next_len = len;
                feed(a, $sformatf("%s, dump %0d before the change", where, n), words);
                a.epoch += from_len;
              end
              a.first = 1'b0;
            end else if (kind == 2) begin
              // Clone of the slot that the loss test left tracking
              @(negedge clk);
              clone.valid = 1'b1;
              clone.source = 22;
              clone.target = 23;
              clone.generation = GEN_W'(generation % 16);
              clone.freq_offset = 200;
              @(negedge clk);
              clone = '0;
              wait_idle(10);
              a.generation = generation % 16;
              generation++;
            end
            a.int_len = len;
            a.next_len = len;
            restart_run(a, levels[ci], (kind == 1) ? 0 : 2, where, reading, lock_after, settle);
            mean += reading / real'(RUNS);
            if (settle < 0 || settle > 40) late++;
            if (lock_after > latest_lock) latest_lock = lock_after;
          end
          $display("C/N0 after a %s, %0d ms, %0d dB-Hz: mean reading %0.2f 40 dumps after phase lock, phase lock by dump %0d, %0d of %0d runs without three single readings in a row within 2 dB by then",
                   name, lengths[li], levels[ci], mean, latest_lock, late, RUNS);
          if ((mean - real'(levels[ci]) > 2.0) || (real'(levels[ci]) - mean > 2.0)) begin
            fail($sformatf("C/N0 after a %s, %0d ms, %0d dB-Hz: reads %0.2f 40 dumps after phase lock", name,
                           lengths[li], levels[ci], mean));
          end
        end
      end
    end
    empty_slot(23, (generation - 1) % 16);
  endtask

  // CLOSED-LOOP PLANT
  // The plant integrates carrier and code against the committed rates and steps. A commit
  // applies at the start of the integration whose start epoch equals its target.
  real plant_code_frac = -1.0;  // code rate below the NCO's quantum, or natural if negative
  real plant_cn0 = 0.0;  // C/N0 of the noise added to every tap in dB-Hz, or none if 0
  real plant_accel = 0.0;  // carrier Doppler rate from plant_step_at on, Hz/s
  int  plant_step_at = -1;  // dump index of the acceleration step
  bit  plant_watch = 1'b0;  // read the lock flags after every dump
  real plant_tau_mean;  // code error over the last quarter of the run, chips
  real plant_phase_peak;  // largest carrier error from the step on, cycles
  real plant_slip;  // carrier error gained from the step to the end, cycles
  int  plant_unlocked_ms;  // longest stretch without phase lock from the step on
  int  plant_lost;  // dumps that showed the lost flag
  task automatic run_plant(input int slot, input band_e band, input int fdma, input int profile,
                           input int int_len, input real freq_error_hz, input real code_error_chips,
                           input int dumps, input real amplitude, output real phase_error,
                           output real freq_error, output real code_error);
    real                 samples_per_ms;
    real                 carrier_hz;
    real                 code_hz;
    real                 true_freq;  // cycles per sample
    real                 true_code;  // chips per sample
    real                 nco_freq;
    real                 nco_code;
    real                 phase;  // carrier error at the integration start, cycles
    real                 tau;  // code error, received minus prompt, chips
    real                 offset;
    real                 unwrapped;  // carrier error without the Costas wrap
    real                 step_phase;
    int                  unlocked;
    logic         [31:0] epoch;
    logic         [31:0] carr_rate;
    logic         [31:0] code_rate;
    rate_commit_t        pending                                                  [$];
    int                  base;
    dump_args_t          a;
    samples_per_ms = (band == BAND_GPS) ? 10000.0 : 20000.0;
    carrier_hz     = (band == BAND_GPS) ? 1575.42e6 : (1602.0e6 + 0.5625e6 * fdma);
    code_hz        = (band == BAND_GPS) ? 1.023e6 : 0.511e6;
    true_freq      = 2000.0 / (samples_per_ms * 1000.0);
    true_code      = (code_hz + 2000.0 * code_hz / carrier_hz) / (samples_per_ms * 1000.0);
    if (plant_code_frac >= 0.0) begin
      true_code = ($floor(true_code * 4294967296.0) + plant_code_frac) / 4294967296.0;
    end
    nco_freq       = true_freq - freq_error_hz / (samples_per_ms * 1000.0);
    nco_code       = true_code;
    carr_rate      = 32'($rtoi(nco_freq * 4294967296.0));
    code_rate      = 32'($rtoi(nco_code * 4294967296.0));
    phase          = 0.3;
    tau            = code_error_chips;
    offset         = 0.5;  // tap offset of spacing 4
    epoch          = 32'd20000;
    a              = default_args(slot, 7);
    a.band         = band;
    a.fdma         = fdma;
    a.profile      = profile;
    a.int_len      = int_len;
    a.next_len     = int_len;
    base           = commits.size();
    plant_tau_mean = 0.0;
    plant_phase_peak = 0.0;
    plant_slip = 0.0;
    plant_unlocked_ms = 0;
    plant_lost = 0;
    unwrapped = 0.0;
    step_phase = 0.0;
    unlocked = 0;
    for (int n = 0; n < dumps; n++) begin
      real n_samples;
      real mean_phase;
      real mean_tau;
      real dfreq;
      real amp;
      real e_amp;
      real l_amp;
      real rate;  // cycles per sample squared
      real sigma;
      rate = (plant_step_at >= 0 && n >= plant_step_at) ?
          plant_accel / (samples_per_ms * samples_per_ms * 1.0e6) : 0.0;
      if (n == plant_step_at) step_phase = unwrapped;
      // Updates that apply at this integration's start
      for (int k = 0; k < pending.size(); k++) begin
        if (pending[k].rate_b.target == epoch) begin
          carr_rate = pending[k].rate_a.carr_rate;
          code_rate = pending[k].rate_a.code_rate;
          phase -= real'(pending[k].rate_b.carr_step) / 65536.0;
          unwrapped -= real'(pending[k].rate_b.carr_step) / 65536.0;
          tau -= real'(pending[k].rate_b.code_step) / 32768.0;
          pending.delete(k);
          break;
        end
      end
      nco_freq = real'($signed(carr_rate)) / 4294967296.0;
      nco_code = real'(code_rate) / 4294967296.0;
      n_samples = samples_per_ms * int_len;
      dfreq = true_freq - nco_freq;
      mean_phase = phase + dfreq * n_samples / 2.0 + rate * n_samples * n_samples / 6.0;
      mean_tau = tau + (true_code - nco_code) * n_samples / 2.0;
      amp = amplitude * int_len;
      if (dfreq * n_samples != 0.0) begin
        amp = amp * $sin(PI * dfreq * n_samples) / (PI * dfreq * n_samples);
      end
      e_amp = amp * (1.0 - ((offset - mean_tau) > 0 ? (offset - mean_tau) : (mean_tau - offset)));
      l_amp = amp * (1.0 - ((offset + mean_tau) > 0 ? (offset + mean_tau) : -(offset + mean_tau)));
      amp = amp * (1.0 - (mean_tau > 0 ? mean_tau : -mean_tau));
      a.epoch = epoch + 32'(int_len);
      a.first = (n == 0);
      a.carr_rate = carr_rate;
      a.code_rate = code_rate;
      sigma = (plant_cn0 > 0.0) ?
          amplitude * int_len / $sqrt(2.0 * (10.0 ** (plant_cn0 / 10.0)) * int_len * 1.0e-3) : 0.0;
      a.pp_i = $rtoi(amp * $cos(2.0 * PI * mean_phase) + sigma * gauss());
      a.pp_q = $rtoi(amp * $sin(2.0 * PI * mean_phase) + sigma * gauss());
      a.pe_i = $rtoi(e_amp * $cos(2.0 * PI * mean_phase) + sigma * gauss());
      a.pe_q = $rtoi(e_amp * $sin(2.0 * PI * mean_phase) + sigma * gauss());
      a.pl_i = $rtoi(l_amp * $cos(2.0 * PI * mean_phase) + sigma * gauss());
      a.pl_q = $rtoi(l_amp * $sin(2.0 * PI * mean_phase) + sigma * gauss());
      send(make_dump(a));
      phase += dfreq * n_samples + rate * n_samples * n_samples / 2.0;
      unwrapped += dfreq * n_samples + rate * n_samples * n_samples / 2.0;
      phase -= $floor(phase + 0.5);
      tau += (true_code - nco_code) * n_samples;
      if (n >= dumps - dumps / 4) plant_tau_mean += mean_tau / real'(dumps / 4);
      true_freq += rate * n_samples;
      true_code += rate * n_samples * code_hz / carrier_hz;
      if ((plant_step_at >= 0) && (n >= plant_step_at)) begin
        real excursion;
        excursion = unwrapped - step_phase;
        if (excursion < 0.0) excursion = -excursion;
        if (excursion > plant_phase_peak) plant_phase_peak = excursion;
      end
      epoch += 32'(int_len);
      wait_commits(base + n + 1, 1000);
      if (commits.size() != base + n + 1) begin
        fail("plant: commit missing");
        break;
      end
      pending.push_back(commits[base+n].commit);
      if (plant_watch) begin
        logic [31:0] status;
        wait_idle(4);
        read(slot, 0, status);
        if (status[2]) plant_lost++;
        if ((plant_step_at >= 0) && (n >= plant_step_at)) begin
          unlocked = status[0] ? 0 : unlocked + int_len;
          if (unlocked > plant_unlocked_ms) plant_unlocked_ms = unlocked;
        end
      end
    end
    plant_slip = unwrapped - step_phase;
    phase_error = phase - $floor(2.0 * phase + 0.5) / 2.0;  // Costas ambiguity
    freq_error  = (true_freq - nco_freq) * samples_per_ms * 1000.0;
    code_error  = tau;
  endtask

  task automatic test_pull_in();
    real phase_error;
    real freq_error;
    real code_error;
    logic [31:0] status;
    // Power lock, and so phase lock, needs the estimators to see noise
    plant_cn0 = 55.0;
    run_plant(40, BAND_GPS, 0, 0, 1, 12.0, 0.15, 400, 20000.0, phase_error, freq_error, code_error);
    $display(
        "pull-in, GPS 1 ms, 12 Hz and 0.15 chip off: after 400 ms phase %0.4f cycle, frequency %0.3f Hz, code %0.4f chip",
        phase_error, freq_error, code_error);
    if ((phase_error > 0.03) || (phase_error < -0.03)) fail("pull-in phase error");
    if ((freq_error > 0.5) || (freq_error < -0.5)) fail("pull-in frequency error");
    if ((code_error > 0.03) || (code_error < -0.03)) fail("pull-in code error");
    read(40, 0, status);
    if (!status[0]) fail("no phase lock after pull-in");
    run_plant(41, BAND_GLO, 3, 1, 5, 4.0, -0.1, 200, 4000.0, phase_error, freq_error, code_error);
    $display(
        "dynamic, GLONASS k=3 5 ms, 4 Hz and -0.1 chip off: after 1 s phase %0.4f cycle, frequency %0.3f Hz, code %0.4f chip",
        phase_error, freq_error, code_error);
    if ((phase_error > 0.03) || (phase_error < -0.03)) fail("dynamic phase error");
    if ((freq_error > 0.5) || (freq_error < -0.5)) fail("dynamic frequency error");
    if ((code_error > 0.03) || (code_error < -0.03)) fail("dynamic code error");
    plant_cn0 = 0.0;
  endtask

  // TEST: CLONE
  task automatic test_clone();
    dump_args_t a;
    int base;
    rate_commit_t source_last;
    base = commits.size();
    source_last = commits[base-1].commit;
    if (source_last.slot != 41) begin
      fail("clone test needs the dynamic run just before");
      return;
    end
    @(negedge clk);
    clone.valid = 1'b1;
    clone.source = 41;
    clone.target = 43;
    clone.generation = 7;
    clone.freq_offset = 1000;
    @(negedge clk);
    clone = '0;
    wait_idle(10);
    a = default_args(43, 7);
    a.band = BAND_GLO;
    a.fdma = 3;
    a.profile = 1;
    a.carr_rate = 32'd12345;
    a.pp_i = 20000;
    a.pp_q = 0;
    send(make_dump(a));
    wait_commits(base + 1, 500);
    if (commits.size() != base + 1) fail("no commit from the clone target");
    else if (commits[base].commit.rate_a.carr_rate != source_last.rate_a.carr_rate + 32'd1000) begin
      fail($sformatf(
           "clone carrier rate %0d, source %0d plus 1000",
           commits[base].commit.rate_a.carr_rate,
           source_last.rate_a.carr_rate
           ));
    end
    $display("clone: target starts from the source's integrators plus the offset");
  endtask

  // TEST: CLONE ONTO 1 MS TARGETS
  // Two events back to back behind a dump in progress, each target's first dump right after.
  // The source (slot 45) ran at 5 ms with the F and A that the filter test computed. A is per
  // ms, so each 1 ms dump of a target moves F by A once. The first target's words follow the
  // model after each dump, and its PRIME dump, still 80 degrees off, must not show phase lock.
  task automatic test_clone_rate();
    dump_args_t a;
    dump_args_t other;
    int base;
    longint expected;
    logic [31:0] status;
    int locked_after[3];
    logic [31:0] words[8];
    real phi;
    base = commits.size();
    other = default_args(36, 7);
    fork
      send(make_dump(other));
      begin
        repeat (20) @(negedge clk);
        clone.valid = 1'b1;
        clone.source = 45;
        clone.target = 46;
        clone.generation = 5;
        clone.freq_offset = 500;
        @(negedge clk);
        clone.target = 47;
        clone.generation = 3;
        clone.freq_offset = -300;
        @(negedge clk);
        clone = '0;
      end
    join
    a = default_args(46, 5);
    a.profile = 0;
    a.epoch = 32'd7000;
    a.carr_rate = 32'd99;
    phi = 2.0 * PI * 80.0 / 360.0;
    for (int n = 0; n < 3; n++) begin
      a.first = (n == 0);
      a.pp_i = (n < 2) ? $rtoi(20000.0 * $cos(phi)) : 20000;
      a.pp_q = (n < 2) ? $rtoi(20000.0 * $sin(phi)) : 0;
      send(make_dump(a));
      if (n == 0) begin
        dump_args_t b;
        b = default_args(47, 3);
        b.epoch = 32'd7000;
        b.carr_rate = 32'd77;
        send(make_dump(b));
      end
      a.epoch += 1;
      wait_commits(base + 3 + n, 1000);
      wait_idle(4);
      check_words(46, $sformatf("first clone target dump %0d", n), words);
      locked_after[n] = words[0][0];
    end
    if (commits.size() != base + 5) begin
      fail($sformatf("clone onto 1 ms: %0d commits for 5 dumps", commits.size() - base));
      for (int k = base; k < commits.size(); k++) $display("  commit slot %0d", commits[k].commit.slot);
      return;
    end
    expected = (filter_freq + (longint'(500) <<< 16)) >>> 16;
    if (commits[base+1].commit.slot != 46 || commits[base+1].commit.rate_a.carr_rate != 32'(expected))
      fail($sformatf("first target's first rate %0d, expected %0d",
                     commits[base+1].commit.rate_a.carr_rate, expected));
    expected = (filter_freq - (longint'(300) <<< 16)) >>> 16;
    if (commits[base+2].commit.slot != 47 || commits[base+2].commit.rate_a.carr_rate != 32'(expected))
      fail($sformatf("second target's first rate %0d, expected %0d",
                     commits[base+2].commit.rate_a.carr_rate, expected));
    // PRIME dump: the PLL and FLL hold, and F adds A once for the 1 ms that passed
    expected = (filter_freq + (longint'(500) <<< 16) + filter_accel) >>> 16;
    if (commits[base+3].commit.rate_a.carr_rate != 32'(expected))
      fail($sformatf("PRIME rate %0d, expected %0d (F plus A once)",
                     commits[base+3].commit.rate_a.carr_rate, expected));
    if (locked_after[1]) fail("phase lock at 80 degrees on the PRIME dump");
    $display("clone onto 1 ms: both events served, F moves by A per ms (A %0d)", filter_accel);
  endtask

  // TEST: AIDING AT K = +7
  // A clone with a large offset makes the first commit's aiding term large enough to tell
  // the ratio of channel +7 from its neighbours.
  task automatic test_aid_edge();
    dump_args_t a;
    int base;
    longint rate;
    longint aid;
    longint code;
    longint phase;
    rate_commit_t c;
    base = commits.size();
    @(negedge clk);
    clone.valid = 1'b1;
    clone.source = 42;
    clone.target = 39;
    clone.generation = 7;
    clone.freq_offset = 100000;
    @(negedge clk);
    clone = '0;
    a = default_args(39, 7);
    a.band = BAND_GLO;
    a.fdma = 7;
    a.next_len = 2;
    a.carr_rate = 32'd12345;
    a.code_rate = 32'd200000000;
    send(make_dump(a));
    wait_commits(base + 1, 500);
    if (commits.size() != base + 1) begin
      fail("no commit from the GLONASS clone target");
      return;
    end
    rate = (filter_freq_glo >>> 17) + 100000;
    aid = aid_ratio(BAND_GLO, 7);
    code = (longint'(a.code_rate) <<< 16) + ((aid * (rate - 12345)) >>> 24);
    phase = (code & 65535) * 40000;
    c = commits[base].commit;
    if (c.rate_a.carr_rate != 32'(rate)) fail($sformatf("k = +7 carrier rate %0d, expected %0d", c.rate_a.carr_rate, rate));
    if (c.rate_a.code_rate != 32'(code >>> 16))
      fail($sformatf("k = +7 code rate %0d, expected %0d", c.rate_a.code_rate, code >>> 16));
    if (c.rate_b.code_step != 16'(phase >>> 33))
      fail($sformatf("k = +7 code step %0d, expected %0d", c.rate_b.code_step, phase >>> 33));
    $display("aiding at k = +7: ratio %0d, code rate %0d", aid, code >>> 16);
  endtask

  // TEST: SHORT DUMP
  // A mode update closes a 5 ms integration after 2 ms. The short dump commits nothing, and
  // the loss timer and C/N0 use 2 ms.
  task automatic test_short();
    dump_args_t a;
    int base;
    logic [31:0] status;
    logic [31:0] rdata;
    logic [31:0] words[8];
    dump_t d;
    a = default_args(31, 7);
    a.profile = 4;
    a.int_len = 5;
    a.next_len = 5;
    a.epoch = 32'd3000;
    a.pp_i = 3000;
    base = commits.size();
    for (int n = 0; n < 8; n++) begin
      a.first = (n == 0);
      a.pp_i = 3000 + 40 * (n % 3);
      a.pp_q = (n % 2) ? 300 : -300;
      send(make_dump(a));
      a.epoch += 5;
      wait_commits(base + n + 1, 500);
    end
    a.epoch -= 3;
    a.next_len = 1;
    a.pp_q = 500;
    d = make_dump(a);
    d.flags.short_int = 1'b1;
    send(d);
    wait_idle(300);
    if (commits.size() != base + 8) fail($sformatf("%0d commits for 8 dumps and a short one", commits.size() - base));
    read(31, 0, status);
    if (status[31:16] != 16'(7 * 5 + 2))
      fail($sformatf("loss timer %0d after the short dump, expected %0d", status[31:16], 7 * 5 + 2));
    check_words(31, "short dump", words);
    a.int_len = 1;
    a.epoch += 1;
    send(make_dump(a));
    wait_commits(base + 9, 500);
    if (commits.size() != base + 9) fail("no commit after the short dump");
    else if (commits[base+8].commit.rate_b.target != a.epoch + 1) fail("target after the short dump");
    read(31, 0, status);
    if (status[31:16] != 16'(7 * 5 + 3)) fail("loss timer after the dump that followed");
    $display("short dump: no commit, timer and C/N0 over the 2 ms that passed");
  endtask

  // TEST: NOISELESS CODE BIAS
  // The code rate lies 0.9 of the NCO's quantum above a representable value. The DLL's
  // integrator and the carried fraction must bring the code error well below the 2 ns of the
  // transmission time target.
  task automatic test_code_bias();
    real phase_error;
    real freq_error;
    real code_error;
    real chip_ns;
    plant_code_frac = 0.9;
    run_plant(32, BAND_GLO, -7, 1, 5, 0.0, 0.0, 3000, 4000.0, phase_error, freq_error, code_error);
    chip_ns = 1.0e3 / 0.511;
    $display("code bias GLONASS 5 ms: mean code error over the last 3.75 s %0.3f ns", plant_tau_mean * chip_ns);
    if ((plant_tau_mean * chip_ns > 0.5) || (plant_tau_mean * chip_ns < -0.5))
      fail("GLONASS code bias above 0.5 ns");
    run_plant(33, BAND_GPS, 0, 0, 1, 0.0, 0.0, 3000, 20000.0, phase_error, freq_error, code_error);
    chip_ns = 1.0e3 / 1.023;
    $display("code bias GPS 1 ms: mean code error over the last 750 ms %0.3f ns", plant_tau_mean * chip_ns);
    if ((plant_tau_mean * chip_ns > 0.5) || (plant_tau_mean * chip_ns < -0.5))
      fail("GPS code bias above 0.5 ns");
    plant_code_frac = -1.0;
  endtask

  // TEST: 10 G STEP
  // At 55 dB-Hz, because power lock and so phase lock needs the estimators to see noise, on the
  // dynamic profile with its worked loss time of 500 ms. The lost flag must stay clear and the
  // carrier must not slip.
  task automatic test_step();
    real phase_error;
    real freq_error;
    real code_error;
    plant_watch = 1'b1;
    plant_step_at = 100;
    plant_cn0 = 55.0;
    for (int sys = 0; sys < 2; sys++) begin
      band_e band;
      band = sys ? BAND_GLO : BAND_GPS;
      plant_accel = 98.0665 * (sys ? (1602.0e6 + 0.5625e6 * 2) : 1575.42e6) / 299792458.0;
      run_plant(34 + sys, band, 2, 3, 5, 0.0, 0.0, 260, 4000.0, phase_error, freq_error,
                code_error);
      $display("10 g step %s: peak carrier error %0.3f cycle, longest without phase lock %0d ms, slip %0.3f cycle, lost %0d",
               band.name(), plant_phase_peak, plant_unlocked_ms, plant_slip, plant_lost);
      if (plant_lost != 0) fail("lock lost across the 10 g step");
      if ((plant_slip > 0.1) || (plant_slip < -0.1)) fail("carrier slip across the 10 g step");
    end
    plant_watch = 1'b0;
    plant_step_at = -1;
    plant_accel = 0.0;
    plant_cn0 = 0.0;
  endtask

  // TEST: OVERFLOW
  task automatic test_overflow();
    dump_t burst[$];
    int base;
    int drops_before;
    int unsigned violations;
    violations = 0;
    model_on = 1'b0;
    $assertoff;
    base = commits.size();
    drops_before = drops;
    for (int n = 0; n < 300; n++) begin
      dump_args_t a;
      a = default_args(n % NUM_SLOT, 8);
      a.first = (n < NUM_SLOT);
      a.epoch = 32'd40000 + 32'(n / NUM_SLOT);
      burst.push_back(make_dump(a));
    end
    fork
      send_burst(burst);
      begin
        int accepted;
        int dropped;
        int outstanding;
        accepted = 0;
        dropped = 0;
        outstanding = 0;
        // A drop pulses one cycle after its transfer, which needs a full queue, so the dumps
        // still outstanding before that transfer must number at least the depth.
        for (int k = 0; k < 302; k++) begin
          @(posedge clk);
          #1;
          if (overflow) begin
            if (outstanding < QUEUE_DEPTH) violations++;
            dropped++;
          end
          outstanding = accepted - dropped - (commits.size() - base);
          if (dump_take && dump.valid) accepted++;
        end
      end
    join
    wait_commits(base + 300 - (drops - drops_before), 300 * 100);
    wait_idle(100);
    $asserton;
    if (drops == drops_before) fail("no overflow pulse for 300 dumps in 300 cycles");
    if (violations != 0) fail("overflow pulse while the queue was not full");
    if ((commits.size() - base) + (drops - drops_before) != 300) begin
      fail($sformatf(
           "%0d commits and %0d drops for 300 dumps", commits.size() - base, drops - drops_before));
    end
    $display(
        "overflow: %0d of 300 back-to-back dumps dropped with a pulse each, the rest processed",
        drops - drops_before);
  endtask

  // TEST: RESET IN TRAFFIC
  task automatic test_reset_in_traffic();
    dump_t burst[$];
    for (int n = 0; n < 20; n++) begin
      dump_args_t a;
      a = default_args(n, 9);
      burst.push_back(make_dump(a));
    end
    send_burst(burst);
    wait_idle(150);
    rst_n = 1'b0;
    @(negedge clk);
    if (commit.valid || reg_ready || lock_lost || overflow) fail("outputs active in reset");
    @(negedge clk);
    rst_n   = 1'b1;
    commits = {};
    model_restart();
    model_on = 1'b1;
    wait_idle(2000);
    if (commits.size() != 0) fail("dumps from before the reset were processed");
    if (!init_done) fail("init_done low after reset");
    $display("reset in traffic: queue emptied, state cleared");
  endtask

  `include "loop/loop_aid_tests.svh"

  initial begin
    set_profiles();
    model_profiles();
    do_reset();
    test_init();
    test_first_dump();
    test_generations();
    test_refused();
    test_budget();
    test_split_bit();
    test_filter(45, BAND_GPS, 0, 5);
    test_filter(42, BAND_GLO, 7, 20);
    test_lock();
    test_cn0_noise();
    test_loss();
    test_cn0_restart();
    test_pull_in();
    test_clone();
    test_clone_rate();
    test_aid_edge();
    test_short();
    test_code_bias();
    test_step();
    test_overflow();
    test_reset_in_traffic();
    test_aid();
    $display("model: %0d commits and %0d window reads compared", model_commits, model_checks);
    if (model_commits == 0 || model_checks == 0) fail("nothing compared with the model");
    if (errors == 0) $display("TEST PASSED: unit_loop");
    else $display("TEST FAILED: unit_loop with %0d errors", errors);
    $finish;
  end

endmodule
