// Aided 10 g step of the closed-loop bench: aiding messages from truth on the loop's drain port.

  // AIDING SOURCE
  // One message per ms of signal, tagged on the input sample and handed to the drain port once
  // its latency has passed in signal time. FREQ carries the error, RATE is the truth.
  localparam real         AID_ERROR_HZ = 1.0;      // rms
  localparam real         AID_LATENCY = 10.0e-3;   // s
  localparam real         AID_PERIOD = 1.0e-3;     // s
  localparam real         AID_CN0 = 30.0;          // dB-Hz
  localparam int unsigned AID_WORD = 6;            // LOOP_AID
  localparam int unsigned AID_CHECK_FROM_MS = 50;  // first read that must show the aid applied
  localparam int unsigned AID_MAX_AGE = 100;       // ms, AID_CTRL at reset
  localparam int unsigned AID_DRAIN_WAIT = 1;

  // Aided profile
  localparam int unsigned AIDED_LEN = 10;
  localparam int unsigned AIDED_PLL_ORDER = 3;
  localparam bit          AIDED_AMBIGUITY = 1'b1;
  localparam bit          AIDED_FLL = 1'b0;
  localparam int unsigned AIDED_PLL_K1 = 2092615;
  localparam int unsigned AIDED_PLL_K2 = 993833;
  localparam int unsigned AIDED_PLL_K3 = 1563;
  localparam int unsigned AIDED_FLL_K1 = 0;
  localparam int unsigned AIDED_FLL_K2 = 0;
  localparam int unsigned AIDED_DLL_K1 = 109951;
  localparam int unsigned AIDED_LOCK_THRESHOLD = 6656;
  localparam int unsigned AIDED_LOSS_TIME = 500;

  bit              aid_on = 0;
  int unsigned     aid_slot;                       // slot of the run in progress
  real             aid_next_tag;                   // s
  logic [AID_GEN_W-1:0] aid_generation;
  int unsigned     aid_sent;
  int unsigned     aid_wait_max;
  real             aid_error_sq;
  int unsigned     aid_reads;
  int unsigned     aid_unapplied;
  int unsigned     aid_stale_reads;
  int unsigned     aid_invalid;
  int unsigned     aid_gen_wrong;

  function automatic real aid_gauss();
    real u1 = (real'($urandom) + 1.0) / 4294967296.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  task automatic aid_write_word(input int unsigned slot, input int unsigned word, input logic [31:0] data);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.slot  = SLOT_W'(slot);
    reg_req.word  = 4'(word);
    reg_req.write = 1'b1;
    reg_req.wdata = data;
    do @(posedge clk); while (!reg_ready);
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.valid) @(posedge clk);
    if (reg_rsp.error) fail($sformatf("write of slot %0d word %0d answered an error", slot, word));
  endtask

  // Doppler of the truth at tag time, with the error on FREQ
  function automatic aid_msg_t aid_message(band_signal sig, int unsigned slot, real tag_time);
    aid_msg_t m = '0;
    real      error = AID_ERROR_HZ * aid_gauss();
    real      hz = sig.carrier_hz(tag_time) - sig.offset + error;
    real      hz_per_s = (tag_time > sig.step_time) ? -sig.carrier * sig.accel / LIGHT : 0.0;
    aid_error_sq += error * error;
    m.slot = SLOT_W'(slot);
    m.generation = aid_generation;
    m.tag = AID_TAG_W'(longint'($floor(tag_time * INPUT_RATE + 0.5)));
    m.freq = 32'(longint'($floor(hz / sig.rate * 4294967296.0 + 0.5)));
    m.rate = 32'(longint'($floor(hz_per_s * 1.0e-3 / sig.rate * 1099511627776.0 + 0.5)));
    return m;
  endfunction

  // Drain port write, valid held until the loop takes it
  task automatic aid_send(input aid_msg_t m);
    int unsigned waited = 0;
    @(negedge clk);
    aid_wr.valid = 1'b1;
    aid_wr.msg = m;
    do begin
      @(posedge clk);
      waited++;
    end while (!aid_wr_ready);
    @(negedge clk);
    aid_wr = '0;
    aid_sent++;
    if (waited - 1 > aid_wait_max) aid_wait_max = waited - 1;
  endtask

  // LOOP_AID of the slot against what the source has sent
  task automatic aid_check_word(input int unsigned slot, input real t);
    logic [31:0] word;
    read_word(slot, AID_WORD, word);
    aid_reads++;
    if (word[15:8] != aid_generation) begin
      aid_gen_wrong++;
      if (aid_gen_wrong <= 3)
        fail($sformatf("slot %0d LOOP_AID generation %0d, the drain port's generation is %0d", slot, word[15:8],
                       aid_generation));
    end
    if (!word[0]) fail($sformatf("slot %0d LOOP_AID enable clear at %.3f s after it was written", slot, t));
    if (word[3]) aid_stale_reads++;
    if (t >= AID_CHECK_FROM_MS * 1.0e-3) begin
      if (!word[1]) aid_invalid++;
      if (!word[2]) aid_unapplied++;
    end
  endtask

  // Called for every block of a tracking run before its dumps are sent
  task automatic aid_block(input band_signal sig, input int unsigned slot, input longint b, input real t);
    aid_slot = slot;
    if (!aid_on) return;
    if (b == 0) begin
      aid_generation = AID_GEN_W'(1 + $urandom_range(254));
      for (int s = 0; s < NUM_SLOT; s++) aid_gen[s] = aid_generation;
      aid_cfg.max_age = 16'(AID_MAX_AGE);
      aid_write_word(slot, AID_WORD, 32'd1);
      aid_next_tag = 0.0;
    end
    while (aid_next_tag + AID_LATENCY <= t) begin
      aid_send(aid_message(sig, slot, aid_next_tag));
      aid_next_tag += AID_PERIOD;
      aid_check_word(slot, t);
    end
  endtask

  // PROFILE
  // The aided profile of the loop specification, in the place that the bench's mode switch picks
  // for the length
  function automatic int unsigned aid_profile_index(int unsigned len);
    return len >= 20 ? 3 : (len >= 10 ? 2 : 1);
  endfunction

  function automatic loop_profile_t aided_profile();
    loop_profile_t p = '0;
    p.pll_order = 2'(AIDED_PLL_ORDER);
    p.ambiguity = AIDED_AMBIGUITY;
    p.fll = AIDED_FLL;
    p.pll_k[0] = AIDED_PLL_K1;
    p.pll_k[1] = AIDED_PLL_K2;
    p.pll_k[2] = AIDED_PLL_K3;
    p.fll_k[0] = AIDED_FLL_K1;
    p.fll_k[1] = AIDED_FLL_K2;
    p.dll_k = AIDED_DLL_K1;
    p.lock_threshold = 16'(AIDED_LOCK_THRESHOLD);
    p.loss_time = 16'(AIDED_LOSS_TIME);
    return p;
  endfunction

  // CAMPAIGN
  // 10 g step at 30 dB-Hz in the aided profile, aided from truth with 1 Hz rms and 10 ms latency.
  // The slot is armed from truth, as in the C/N0 campaign, because the pull-in range is stated
  // from 35 dB-Hz only, and it leaves the pull-in profile on the first bit edge after 20 ms. The
  // pull-in profile runs without its FLL here, because at 30 dB-Hz the wide FLL at 1 ms can move
  // the carrier by 25 Hz or more within those first dumps, and the aided profile, which has no
  // FLL, then holds a false lock 50 Hz off at 10 ms. The aided profile's
  // slowest root (0.9531 per 10 ms) takes about a second to settle the switch, so slips and
  // losses count from 1.6 s, 400 ms before the step. Aiding is on from the start and reaches the
  // integrator bumplessly.
  task automatic run_aided();
    run_cfg_t    rc;
    run_result_t res;
    int unsigned seeds;
    int unsigned index = aid_profile_index(AIDED_LEN);
    loop_cfg_t   saved = cfg;

    cfg.profile[index] = aided_profile();
    cfg.profile[0].fll = 1'b0;
    for (int sys = 0; sys < 2; sys++) if (system_only < 0 || sys == system_only) begin
      int unsigned slips;
      int unsigned lost;
      int unsigned bad;
      real         peak;
      real         unlocked;
      int unsigned sent;
      int unsigned wait_max;
      real         error_sq;
      int unsigned reads;
      int unsigned unapplied;
      int unsigned stale;
      int unsigned invalid;
      int unsigned unlocked_end;
      int unsigned pulses;
      logic [31:0] word;
      bit          ended_off;
      string       label;
      unlocked_end = 0;
      slips = 0;
      lost = 0;
      bad = 0;
      peak = 0.0;
      unlocked = 0.0;
      sent = 0;
      wait_max = 0;
      error_sq = 0.0;
      reads = 0;
      unapplied = 0;
      stale = 0;
      invalid = 0;
      seeds = seeds_given > 0 ? seeds_given : (full ? 25 : 1);
      for (int n = 0; n < seeds; n++) begin
        rc = base_cfg(band_e'(sys));
        rc.cn0 = AID_CN0;
        rc.accel = 10.0 * GRAVITY;
        rc.pull_ms = 20;
        rc.int_len = AIDED_LEN;
        rc.step_ms = full ? 2000 : 1400;
        rc.total_ms = rc.step_ms + (full ? 1000 : 400);
        rc.window_ms = rc.step_ms - 400;
        rc.freq_error = 0.0;
        rc.phase_error = 0.02;
        aid_sent = 0;
        aid_wait_max = 0;
        aid_error_sq = 0.0;
        aid_reads = 0;
        aid_unapplied = 0;
        aid_stale_reads = 0;
        aid_invalid = 0;
        aid_gen_wrong = 0;
        aid_on = !$test$plusargs("AID_OFF");
        run_track(rc, seed0 * 1000 + 150 + n, res);
        aid_on = 0;
        // The run's lost count holds a last read without lock as one more loss. Loss of lock is
        // the lost flag, so that read is taken apart here.
        read_word(aid_slot, 0, word);
        ended_off = !word[0] || !word[1];
        pulses = res.lost - (ended_off ? 1 : 0);
        if (pulses == 0 && word[2]) pulses = 1;
        slips += res.slips;
        lost += pulses;
        unlocked_end += ended_off;
        if (res.slips > 0 || pulses > 0) bad++;
        if (res.phase_peak > peak) peak = res.phase_peak;
        if (res.unlocked_peak > unlocked) unlocked = res.unlocked_peak;
        sent += aid_sent;
        if (aid_wait_max > wait_max) wait_max = aid_wait_max;
        error_sq += aid_error_sq;
        reads += aid_reads;
        unapplied += aid_unapplied;
        stale += aid_stale_reads;
        invalid += aid_invalid;
      end
      // +AID_OFF runs the same slots without messages, as a control that is no figure
      if ($test$plusargs("AID_OFF")) label = "CONTROL without aiding:";
      else label = "FIGURE";
      $display("%s aided 10 g step at 30 dB-Hz %s: %0d half-cycle slips and %0d lock losses over %0d seeds (%0d runs with either), target none; largest phase excursion %.3f cycle, longest stretch without lock %.0f ms against a loss time of %0d ms; aided profile at %0d ms, aid from truth with %.2f Hz rms error and %.0f ms latency, %0d messages, longest drain wait %0d cycles (AID_DRAIN_WAIT %0d), aid applied on %0d of %0d reads from %0d ms, stale on %0d; %0d runs ended on a dump without phase lock; runs of %0d ms with the step at %0d ms",
               label, system_name(band_e'(sys)), slips, lost,
               seeds, bad, peak, unlocked * 1000.0, AIDED_LOSS_TIME, AIDED_LEN,
               sent > 0 ? $sqrt(error_sq / sent) : 0.0, AID_LATENCY * 1000.0, sent, wait_max, AID_DRAIN_WAIT,
               reads - unapplied, reads, AID_CHECK_FROM_MS, stale, unlocked_end, rc.total_ms, rc.step_ms);
      if (slips > 0 || lost > 0)
        fail($sformatf("%s aided 10 g step at 30 dB-Hz: %0d slips, %0d lock losses in %0d of %0d runs", system_name(band_e'(sys)),
                       slips, lost, bad, seeds));
      if (sent == 0) fail("no aiding message sent");
      if (wait_max > AID_DRAIN_WAIT)
        fail($sformatf("drain port write waited %0d cycles, above AID_DRAIN_WAIT of %0d (loop specification)", wait_max,
                       AID_DRAIN_WAIT));
      if (unapplied > 0 || invalid > 0)
        fail($sformatf("%s aided runs: %0d of %0d reads from %0d ms without the aid applied and %0d without a valid record",
                       system_name(band_e'(sys)), unapplied, reads, AID_CHECK_FROM_MS, invalid));
      if (stale > 0) fail($sformatf("%s aided runs: %0d reads stale with every aid younger than MAX_AGE", system_name(band_e'(sys)), stale));
    end
    cfg = saved;
  endtask
