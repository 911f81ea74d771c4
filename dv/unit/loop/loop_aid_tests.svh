  // AIDING TESTS
  // The aided carrier rate is predicted by a small reference of the aiding rules. Its dumps run on
  // profile 7, whose carrier gains are zero, so the filters leave F alone and every change of the
  // committed rate comes from the aiding.
  localparam int unsigned AID_PROFILE = 7;

  typedef struct {
    longint f;       // F, 2^-48 cycle per 100 ns
    int     last;    // LA
    bit     applied; // AF
    bit     stale;   // ST
    bit     enable;
    bit     written;
    int     tag_gen;
    int     rf;
    int     rr;
    longint rt;
  } aid_ref_t;

  typedef struct {
    int     slot;
    int     generation;
    longint tag;
    int     freq;
    int     rate;
  } aid_msg_args_t;

  aid_ref_t    aid_ref[NUM_SLOT];
  int unsigned stale_pulses = 0;
  int unsigned drain_waits = 0;      // longest wait of a message on the drain port, in cycles
  int unsigned drain_taken = 0;

  always @(posedge clk) begin
    if (rst_n && aid_stale) stale_pulses++;
    if (rst_n && aid_wr.valid && aid_wr_ready) drain_taken++;
  end

  function automatic longint sat(input longint value, input int bits);
    longint top;
    top = (longint'(1) <<< (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // aid and fresh of a dump from the record, as the aiding section gives them
  function automatic int ref_aid(input aid_ref_t r, input longint sample_time, input int next_len,
                                 input int max_age, input int slot_gen, output bit fresh);
    longint t;
    longint age;
    longint q;
    longint limit;
    t = (sample_time + 40000 * longint'(next_len)) & 48'hffff_ffff_ffff;
    age = (t - r.rt) & 48'hffff_ffff_ffff;
    if (age >= (longint'(1) <<< 47)) age -= longint'(1) <<< 48;
    q = (sat(age, 32) * 26844) >>> 20;
    limit = longint'(max_age) <<< 10;
    fresh = r.enable && r.written && (r.tag_gen == slot_gen) && (q >= -limit) && (q <= limit);
    if (!fresh) return 0;
    return int'(sat(longint'(r.rf) + ((longint'(r.rr) * q) >>> 18), 32));
  endfunction

  // Committed carrier rate of an aided dump of a GPS slot, with its effect on the reference
  function automatic int ref_dump(input int slot, input bit init, input bit from_clone,
                                  input int carr_rate, input longint sample_time,
                                  input int next_len, output bit pulse);
    aid_ref_t r;
    bit fresh;
    bit applied;
    int aid;
    int rate;
    r = aid_ref[slot];
    if (init && !from_clone) begin
      r.f = longint'($signed(carr_rate)) <<< 16;
      r.last = 0;
      r.applied = 1'b0;
    end
    applied = r.applied;
    aid = ref_aid(r, sample_time, next_len, int'(aid_cfg.max_age), int'(aid_gen[slot]), fresh);
    if (fresh && !applied) r.f = sat(r.f - (longint'(aid) <<< 16), 50);
    else if (!fresh && applied) r.f = sat(r.f + (longint'(r.last) <<< 16), 50);
    rate = int'(sat(sat(r.f >>> 16, 32) + longint'(aid), 32));
    pulse = r.enable && !fresh && (applied || r.stale) && !r.stale;
    r.stale = r.enable && !fresh && (applied || r.stale);
    r.last = aid;
    r.applied = fresh;
    aid_ref[slot] = r;
    return rate;
  endfunction

  task automatic aid_reset();
    aid_wr = '0;
    rsp_delay_max = 0;
    ready_percent = 100;
    cfg.profile[AID_PROFILE] = cfg.profile[0];
    cfg.profile[AID_PROFILE].pll_k = '0;
    cfg.profile[AID_PROFILE].fll_k = '0;
    cfg.profile[AID_PROFILE].fll = 1'b0;
    do_reset();
    aid_gen = '0;
    aid_cfg.max_age = 16'd100;
    for (int s = 0; s < NUM_SLOT; s++) aid_ref[s] = '{default: 0};
    model_on = 1'b0;
    commits = {};
    wait_idle(60);
  endtask

  // One message on the drain port, valid held until ready
  task automatic drain(input aid_msg_args_t m);
    int waited;
    @(negedge clk);
    aid_wr.valid = 1'b1;
    aid_wr.msg.slot = SLOT_W'(m.slot);
    aid_wr.msg.generation = AID_GEN_W'(m.generation);
    aid_wr.msg.tag = AID_TAG_W'(m.tag);
    aid_wr.msg.freq = m.freq;
    aid_wr.msg.rate = m.rate;
    waited = 0;
    @(posedge clk);
    while (!aid_wr_ready) begin
      waited++;
      @(posedge clk);
    end
    if (waited > drain_waits) drain_waits = waited;
    aid_ref[m.slot].written = 1'b1;
    aid_ref[m.slot].tag_gen = m.generation;
    aid_ref[m.slot].rf = m.freq;
    aid_ref[m.slot].rr = m.rate;
    aid_ref[m.slot].rt = m.tag & 48'hffff_ffff_ffff;
    @(negedge clk);
    aid_wr = '0;
  endtask

  task automatic set_enable(input int slot, input bit value);
    logic [31:0] rdata;
    logic error;
    reg_access(slot, 6, 1'b1, 32'(value), rdata, error);
    if (error) fail("LOOP_AID write answered an error");
    aid_ref[slot].enable = value;
  endtask

  // LOOP_AID against the reference
  task automatic check_aid_word(input int slot, input string where);
    logic [31:0] rdata;
    logic [31:0] expected;
    aid_ref_t r;
    r = aid_ref[slot];
    read(slot, 6, rdata);
    expected = '0;
    expected[0] = r.enable;
    expected[1] = r.written && (r.tag_gen == int'(aid_gen[slot]));
    expected[2] = r.applied;
    expected[3] = r.stale;
    expected[15:8] = aid_gen[slot];
    if (rdata != expected) begin
      fail($sformatf("%s: slot %0d LOOP_AID %h, expected %h", where, slot, rdata, expected));
    end
  endtask

  // One aided dump of a GPS slot at 1 ms without phase error, and its commit against the reference
  task automatic aided_dump(input int slot, input int generation, input logic [31:0] epoch,
                            input longint sample_time, input bit init, input bit from_clone,
                            input string where);
    dump_args_t a;
    dump_t d;
    int base;
    int expected;
    bit pulse;
    int pulses;
    a = default_args(slot, generation);
    a.epoch = epoch;
    a.profile = AID_PROFILE;
    a.first = init;
    a.carr_rate = 32'd429497;
    a.pp_q = 0;
    a.pe_q = 0;
    a.pl_q = 0;
    d = make_dump(a);
    d.sample_time = TIME_W'(sample_time);
    base = commits.size();
    pulses = stale_pulses;
    expected = ref_dump(slot, init, from_clone, a.carr_rate, sample_time, a.next_len, pulse);
    send(d);
    wait_commits(base + 1, 500);
    wait_idle(4);
    if (commits.size() != base + 1) begin
      fail($sformatf("%s: no commit", where));
      return;
    end
    if (commits[base].commit.rate_a.carr_rate != 32'(expected)) begin
      fail($sformatf("%s: carrier rate %0d, expected %0d", where,
                     $signed(commits[base].commit.rate_a.carr_rate), expected));
    end
    if (stale_pulses - pulses != (pulse ? 1 : 0)) begin
      fail($sformatf("%s: %0d stale pulses, expected %0d", where, stale_pulses - pulses, pulse));
    end
    check_aid_word(slot, where);
  endtask

  // TEST: AIDING STARTS, GOES STALE, RETURNS AND IS DISABLED
  // The four integrator cases on one slot, each without a jump of the committed rate where the
  // rules say so.
  task automatic test_aid_cases();
    aid_msg_args_t m;
    longint time_now;
    int rates[$];
    int base;
    aid_reset();
    aid_gen[10] = 8'd5;
    check_aid_word(10, "aiding after reset");
    set_enable(10, 1'b1);
    check_aid_word(10, "aiding enabled");
    time_now = 48'h1234_0000_0000;
    m = '{slot: 10, generation: 5, tag: time_now, freq: 1000000, rate: 1 << 20};
    drain(m);
    check_aid_word(10, "record written");
    base = commits.size();
    // Start on the initializing dump, then fresh with AF set on PRIME and TRACK dumps
    aided_dump(10, 1, 32'd100, time_now, 1'b1, 1'b0, "aid starts");
    aided_dump(10, 1, 32'd101, time_now + 40000, 1'b0, 1'b0, "aid fresh, PRIME");
    aided_dump(10, 1, 32'd102, time_now + 80000, 1'b0, 1'b0, "aid fresh, TRACK");
    if (commits[base].commit.rate_a.carr_rate != 32'd429497)
      fail("the first aided commit moved the rate");
    // Stale: the target sample is 200 ms past the tag, and then still stale
    aided_dump(10, 1, 32'd103, time_now + 200 * 40000, 1'b0, 1'b0, "aid stale");
    if (commits[base+3].commit.rate_a.carr_rate != commits[base+2].commit.rate_a.carr_rate)
      fail("the rate jumped when the aiding went stale");
    aided_dump(10, 1, 32'd104, time_now + 201 * 40000, 1'b0, 1'b0, "aid still stale");
    // Return with a new message
    m.tag = time_now + 200 * 40000;
    m.freq = -2500000;
    m.rate = -(1 << 22);
    drain(m);
    aided_dump(10, 1, 32'd105, time_now + 202 * 40000, 1'b0, 1'b0, "aid returns");
    if (commits[base+5].commit.rate_a.carr_rate != commits[base+4].commit.rate_a.carr_rate)
      fail("the rate jumped when the aiding returned");
    aided_dump(10, 1, 32'd106, time_now + 203 * 40000, 1'b0, 1'b0, "aid fresh after return");
    // Disable, which holds the last aided rate without a stale flag
    set_enable(10, 1'b0);
    aided_dump(10, 1, 32'd107, time_now + 204 * 40000, 1'b0, 1'b0, "aid disabled");
    if (commits[base+7].commit.rate_a.carr_rate != commits[base+6].commit.rate_a.carr_rate)
      fail("the rate jumped when the aiding was disabled");
    aided_dump(10, 1, 32'd108, time_now + 205 * 40000, 1'b0, 1'b0, "aid off");
    // A record of another generation is not valid
    set_enable(10, 1'b1);
    aid_gen[10] = 8'd6;
    aided_dump(10, 1, 32'd109, time_now + 206 * 40000, 1'b0, 1'b0, "record of an old generation");
    $display("aiding cases: start, fresh, stale, return, disable and an old record, %0d stale pulses",
             stale_pulses);
  endtask

  // TEST: EXTRAPOLATION AT ITS LIMITS
  // Ages that saturate at 32 bits either way, products that saturate the aid and the committed
  // rate, and ages on both sides of the MAX_AGE bound.
  task automatic test_aid_limits();
    aid_msg_args_t m;
    longint time_now;
    longint limit;
    longint age;
    int epoch;
    aid_reset();
    aid_gen[11] = 8'd1;
    aid_cfg.max_age = 16'hffff;
    set_enable(11, 1'b1);
    time_now = 48'h0000_0100_0000;
    epoch = 500;
    // An age of 2^40 samples saturates and, with the largest MAX_AGE, is still fresh.
    m = '{slot: 11, generation: 1, tag: time_now - (longint'(1) <<< 40), freq: 32'sh7fff0000,
          rate: 32'sh7fffffff};
    drain(m);
    aided_dump(11, 2, epoch, time_now - 40000, 1'b1, 1'b0, "age saturated high");
    epoch++;
    // A tag 2^40 samples ahead with the most negative rate
    m.tag = time_now + (longint'(1) <<< 40);
    m.freq = -32'sh7fff0000;
    m.rate = 32'sh7fffffff;
    drain(m);
    aided_dump(11, 2, epoch, time_now, 1'b0, 1'b0, "age saturated low, rate at -2^31");
    epoch++;
    m.rate = -32'sh80000000;
    drain(m);
    aided_dump(11, 2, epoch, time_now + 40000, 1'b0, 1'b0, "most negative RR");
    epoch++;
    // The wrap of the 48-bit time
    m.tag = 48'hffff_ffff_0000;
    m.freq = 12345;
    m.rate = 1 << 24;
    drain(m);
    aided_dump(11, 2, epoch, 48'h0000_0000_8000 - 40000, 1'b0, 1'b0, "tag before the wrap");
    epoch++;
    // MAX_AGE of 3 ms: the last fresh age and the first stale one
    aid_cfg.max_age = 16'd3;
    limit = 3 << 10;
    age = (limit <<< 20) / 26844;
    while (((age * 26844) >>> 20) <= limit) age++;
    m.tag = time_now;
    m.freq = 4000000;
    m.rate = 1 << 26;
    drain(m);
    aided_dump(11, 2, epoch, time_now + age - 1 - 40000, 1'b0, 1'b0, "age at MAX_AGE");
    epoch++;
    aided_dump(11, 2, epoch, time_now + age - 40000, 1'b0, 1'b0, "age past MAX_AGE");
    epoch++;
    age = age - 8;
    while (((-age * 26844) >>> 20) >= -limit) age++;
    aided_dump(11, 2, epoch, time_now - age + 1 - 40000, 1'b0, 1'b0, "age at -MAX_AGE");
    epoch++;
    aided_dump(11, 2, epoch, time_now - age - 40000, 1'b0, 1'b0, "age past -MAX_AGE");
    $display("aiding limits: saturated ages, products and rates, the wrap and both MAX_AGE bounds");
  endtask

  // TEST: DRAIN PORT AGAINST DUMPS OF THE SAME SLOT
  // A message every cycle that the port takes, while the slot dumps every 80 cycles. Each dump
  // must use the last message taken up to the cycle after its transfer, when the idle unit reads
  // the slot's state, and no message may be lost.
  task automatic test_aid_drain();
    aid_msg_args_t m;
    longint time_now;
    int unsigned sent;
    time taken_at[$];
    int taken_freq[$];
    int base;
    aid_reset();
    aid_gen[20] = 8'd3;
    set_enable(20, 1'b1);
    time_now = 48'h0000_2000_0000;
    base = commits.size();
    sent = 0;
    drain_waits = 0;
    drain_taken = 0;
    fork
      begin
        for (int n = 0; n < 600; n++) begin
          @(negedge clk);
          aid_wr.valid = 1'b1;
          aid_wr.msg.slot = 6'd20;
          aid_wr.msg.generation = 8'd3;
          aid_wr.msg.tag = AID_TAG_W'(time_now);
          aid_wr.msg.freq = 1000 * (n + 1);
          aid_wr.msg.rate = 0;
          begin
            int waited;
            waited = 0;
            @(posedge clk);
            while (!aid_wr_ready) begin
              waited++;
              @(posedge clk);
            end
            if (waited > drain_waits) drain_waits = waited;
          end
          taken_at.push_back($time);
          taken_freq.push_back(1000 * (n + 1));
          sent++;
        end
        @(negedge clk);
        aid_wr = '0;
      end
      begin
        for (int k = 0; k < 6; k++) begin
          dump_args_t a;
          dump_t d;
          repeat (80) @(negedge clk);
          a = default_args(20, 2);
          a.epoch = 32'd3000 + k;
          a.profile = AID_PROFILE;
          a.first = (k == 0);
          a.pp_q = 0;
          a.pe_q = 0;
          a.pl_q = 0;
          d = make_dump(a);
          d.sample_time = TIME_W'(time_now - 40000);
          send(d);
        end
      end
    join
    wait_commits(base + 6, 1000);
    wait_idle(10);
    if (commits.size() != base + 6) begin
      fail($sformatf("drain test: %0d commits for 6 dumps", commits.size() - base));
      return;
    end
    // Replay against the reference, each dump with the record as it stood at its state read
    begin
      int index;
      int taken_before;
      index = 0;
      for (int k = 0; k < 6; k++) begin
        time read_at;
        int expected;
        bit pulse;
        // The transfer is the commit's time less LOOP_COMMIT_CYCLES, and the state is read two
        // cycles after it.
        read_at = commits[base+k].at - 74 * 10 + 10;
        while ((index < taken_at.size()) && (taken_at[index] <= read_at)) index++;
        if (index == 0) begin
          fail("drain test: no message before the first dump");
          continue;
        end
        aid_ref[20].written = 1'b1;
        aid_ref[20].tag_gen = 3;
        aid_ref[20].rf = taken_freq[index-1];
        aid_ref[20].rr = 0;
        aid_ref[20].rt = time_now;
        expected = ref_dump(20, k == 0, 1'b0, 32'd429497, time_now - 40000, 1, pulse);
        if (commits[base+k].commit.rate_a.carr_rate != 32'(expected)) begin
          fail($sformatf("drain test dump %0d: carrier rate %0d, expected %0d from message %0d",
                         k, $signed(commits[base+k].commit.rate_a.carr_rate), expected, index - 1));
        end
      end
    end
    if ((sent != 600) || (drain_taken != 600)) begin
      fail($sformatf("drain test: %0d messages sent and %0d taken of 600", sent, drain_taken));
    end
    if (drain_waits > 1) fail($sformatf("drain port waited %0d cycles, AID_DRAIN_WAIT is 1", drain_waits));
    // The last message stands in the record after the stream.
    aid_ref[20].rf = taken_freq[taken_freq.size()-1];
    aided_dump(20, 2, 32'd3010, time_now - 40000, 1'b0, 1'b0, "record after the stream");
    $display("aiding drain: 600 messages back to back against 6 dumps, longest wait %0d cycles",
             drain_waits);
  endtask

  // TEST: CLONE OF AN AIDED SLOT
  // The target takes the source's record, LA, AF and ENABLE with its integrators, and its first
  // dump commits the source's aided rate plus the offset. A source without a valid record leaves
  // the target's record invalid.
  task automatic test_aid_clone();
    aid_msg_args_t m;
    longint time_now;
    int base;
    int expected;
    aid_reset();
    aid_gen[30] = 8'd4;
    aid_gen[31] = 8'd9;
    aid_gen[32] = 8'd2;
    aid_gen[33] = 8'd7;
    set_enable(30, 1'b1);
    set_enable(32, 1'b1);
    time_now = 48'h0000_3000_0000;
    m = '{slot: 30, generation: 4, tag: time_now, freq: 3000000, rate: 1 << 21};
    drain(m);
    aided_dump(30, 1, 32'd10, time_now, 1'b1, 1'b0, "clone source, first dump");
    aided_dump(30, 1, 32'd11, time_now + 40000, 1'b0, 1'b0, "clone source, PRIME");
    // Clone 30 onto 31 with an offset of 700
    @(negedge clk);
    clone.valid = 1'b1;
    clone.source = 30;
    clone.target = 31;
    clone.generation = 6;
    clone.freq_offset = 700;
    @(negedge clk);
    clone = '0;
    wait_idle(10);
    aid_ref[31] = aid_ref[30];
    aid_ref[31].stale = 1'b0;
    aid_ref[31].tag_gen = 9;
    aid_ref[31].f = aid_ref[30].f + (longint'(700) <<< 16);
    check_aid_word(31, "clone target before its first dump");
    base = commits.size();
    aided_dump(31, 6, 32'd12, time_now + 80000, 1'b1, 1'b1, "clone target's first dump");
    // The source's next dump commits the same aided rate, less the offset.
    aided_dump(30, 1, 32'd12, time_now + 80000, 1'b0, 1'b0, "clone source after the clone");
    expected = int'(commits[base+1].commit.rate_a.carr_rate) + 700;
    if (int'(commits[base].commit.rate_a.carr_rate) != expected) begin
      fail($sformatf("clone target rate %0d, source's %0d plus 700",
                     $signed(commits[base].commit.rate_a.carr_rate),
                     $signed(commits[base+1].commit.rate_a.carr_rate)));
    end
    // A source whose record was never written
    @(negedge clk);
    clone.valid = 1'b1;
    clone.source = 32;
    clone.target = 33;
    clone.generation = 2;
    clone.freq_offset = 0;
    @(negedge clk);
    clone = '0;
    wait_idle(10);
    aid_ref[33] = aid_ref[32];
    aid_ref[33].written = 1'b0;
    check_aid_word(33, "clone from a source without a record");
    $display("aiding clone: record, LA, AF and ENABLE copied, an invalid record stays invalid");
  endtask

  // TEST: RESET WITH A MESSAGE ON THE DRAIN PORT
  // The port takes nothing in reset or in the clear that follows, and takes the held message in
  // its first free cycle after the clear. Reset clears the records and the enable flags.
  task automatic test_aid_reset();
    aid_msg_args_t m;
    int ready_in_reset;
    int taken_in_reset;
    longint unsigned released;
    longint unsigned taken;
    logic [31:0] rdata;
    aid_reset();
    aid_gen[5] = 8'd0;
    set_enable(5, 1'b1);
    m = '{slot: 5, generation: 0, tag: 48'h10_0000, freq: 777, rate: 0};
    drain(m);
    check_aid_word(5, "record before the reset");
    set_enable(6, 1'b1);
    m.slot = 6;
    drain(m);
    check_aid_word(6, "second record before the reset");
    // Hold a message on the port across the reset
    @(negedge clk);
    aid_wr.valid = 1'b1;
    aid_wr.msg.slot = 6'd5;
    aid_wr.msg.generation = 8'd0;
    aid_wr.msg.tag = 48'h20_0000;
    aid_wr.msg.freq = 888;
    aid_wr.msg.rate = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    ready_in_reset = 0;
    taken_in_reset = drain_taken;
    repeat (4) begin
      @(posedge clk);
      if (aid_wr_ready) ready_in_reset++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    released = cycle_count;
    while (!(aid_wr_ready && init_done)) begin
      @(posedge clk);
      if (aid_wr_ready && !init_done) ready_in_reset++;
    end
    taken = cycle_count;
    @(negedge clk);
    aid_wr = '0;
    if (ready_in_reset != 0) fail($sformatf("drain port ready in %0d cycles of reset or clear", ready_in_reset));
    if (drain_taken != taken_in_reset + 1) fail("the held message was not taken once after the reset");
    if (taken - released < 48) fail($sformatf("message taken %0d cycles after the reset, before the clear", taken - released));
    aid_ref[5] = '{default: 0};
    aid_ref[5].written = 1'b1;
    aid_ref[5].rf = 888;
    aid_ref[5].rt = 48'h20_0000;
    check_aid_word(5, "after the reset, the held message taken, ENABLE cleared");
    read(6, 6, rdata);
    if (rdata != 32'h0) fail($sformatf("LOOP_AID of slot 6 after the reset %h, not cleared", rdata));
    $display("aiding reset: no transfer in reset or the clear, the held message taken %0d cycles after it",
             taken - released);
  endtask

  task automatic test_aid();
    test_aid_cases();
    test_aid_reset();
    test_aid_limits();
    test_aid_drain();
    test_aid_clone();
    // Leave the unit as the other tests expect it
    aid_reset();
    model_restart();
    model_on = 1'b1;
  endtask
