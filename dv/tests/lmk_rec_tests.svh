// EVENT record expected from an edge on an event pin
class lmk_rec_edge;
  longint unsigned tag;
  bit              rise;
  int unsigned     input_index;
endclass

class lmk_rec_tests;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "sys_rec_error_issue": sys_rec_error_issue(env);
      "sys_rec_error_space": sys_rec_error_space(env);
      "sys_rec_drop_diff": sys_rec_drop_diff(env);
`ifndef LMK_NO_TRACK
      "sys_rec_drop_dump": sys_rec_drop_dump(env);
`endif
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS

  // Edges on event input 0, one every gap cycles, each expected as one EVENT record
  static task edges(lmk_env env, lmk_strobe_log log, int unsigned count, int unsigned gap,
                    ref lmk_rec_edge expected[$]);
    repeat (count) begin
      lmk_rec_edge edge_ = new();
      bit level = env.tb.events[0];
      @(posedge env.tb.clk);
      env.tb.events[0] <= !level;
      edge_.tag = log.cycle_time(env.cycle() + 1);
      edge_.rise = !level;
      edge_.input_index = 0;
      expected.push_back(edge_);
      env.wait_cycles(gap - 1);
    end
  endtask

  static function void check_event(lmk_record r, bit [31:0] seq, lmk_rec_edge edge_, string what);
    bit ok;
    ok = r.type_ == REC_EVENT && r.slot == 8'hFF && r.seq == seq && r.flags == 16'(edge_.rise) &&
         r.aux == 16'(edge_.input_index) && r.time_ == edge_.tag[48:1] && r.word64(0) == edge_.tag;
    for (int w = 2; w < 12; w++) ok &= r.word[w] == 0;
    lmk_check(ok, $sformatf("%s: %s, expected EVENT seq %0d tag %0d rise %0d input %0d", what,
                            r.sprint(), seq, edge_.tag, edge_.rise, edge_.input_index));
  endfunction

  static task read_drops(lmk_env env, output int unsigned drops[REC_TYPES]);
    bit [31:0] data;
    foreach (drops[t]) begin
      env.host.read(R_REC_DROPS + 16'(4 * t), data);
      drops[t] = data;
    end
  endtask

  static task expect_drops(lmk_env env, int unsigned want[REC_TYPES], string what);
    int unsigned drops[REC_TYPES];
    read_drops(env, drops);
    foreach (drops[t])
      lmk_check(drops[t] == want[t], $sformatf("%s: REC_DROPS[%0d] = %0d, expected %0d", what, t,
                                               drops[t], want[t]));
  endtask

  // Responses of the host raised one by one from the next falling edge
  static task release_responses(lmk_env env, int unsigned count);
    @(negedge env.tb.clk);
    env.mem.b_release = count;
  endtask

  static task hold_responses(lmk_env env);
    @(negedge env.tb.clk);
    env.mem.b_gate = 1'b1;
    env.mem.b_release = 0;
  endtask

  static task restart(lmk_env env);
    env.host.rd_index = 0;
    env.host.write(R_REC_RD_INDEX, 0);
    env.host.write(R_REC_CTRL, 32'h3);
  endtask

  // ERROR RESPONSE WITH A PLACE IN FLIGHT FREED
  // Four bursts are in flight with their responses held. The first response is OKAY and frees a
  // place, and the second, in the next cycle, is SLVERR, so the writer must not use the place.
  static task sys_rec_error_issue(lmk_env env);
    lmk_strobe_log log = new();
    lmk_rec_edge expected[$];
    lmk_record recs[$];
    longint unsigned start;
    int unsigned first;
    int unsigned want[REC_TYPES];
    lmk_axi_burst okay_burst;
    lmk_axi_burst error_burst;

    env.max_cycles = 100_000;
    lmk_sys_tests::bring_up(env, log);
    start = env.cycle();
    env.host.setup_ring(32'h0090_0000, 64);
    env.host.write(R_EVENT_CTRL, 32'h31);
    hold_responses(env);
    first = env.mem.bursts;
    env.mem.inject_error(first + 1, 2'b10);

    // Eight records, four of them issued
    edges(env, log, 8, 24, expected);
    env.wait_cycles(200);
    lmk_check(env.mem.bursts - first == 4 && env.mem.held() == 4,
              $sformatf("%0d bursts issued and %0d held with eight records and no response, expected 4",
                        env.mem.bursts - first, env.mem.held()));
    lmk_sys_tests::expect_read(env, R_REC_NEXT_SEQ, 8, "REC_NEXT_SEQ after eight edges");

    // OKAY for entry 0 in cycle H and SLVERR for entry 1 in cycle H + 1
    release_responses(env, 2);
    env.wait_cycles(60);
    if (env.mem.issued.size() < first + 2) begin
      lmk_fail("the first two bursts were not issued");
      return;
    end
    okay_burst = env.mem.issued[first];
    error_burst = env.mem.issued[first + 1];
    lmk_check(okay_burst.b_cycle != 0 && error_burst.b_cycle == okay_burst.b_cycle + 1,
              $sformatf("responses taken in cycles %0d and %0d, expected two cycles in a row",
                        okay_burst.b_cycle, error_burst.b_cycle));
    $display("OKAY taken in cycle %0d, SLVERR in cycle %0d", okay_burst.b_cycle, error_burst.b_cycle);
    for (int n = first; n < env.mem.issued.size(); n++)
      lmk_check(env.mem.issued[n].aw_valid_cycle <= error_burst.b_cycle,
                $sformatf("AWVALID of burst %0d (entry %0d, seq %0d) rose in cycle %0d, %s %0d",
                          n - first, (env.mem.issued[n].addr - 32'h0090_0000) / 64,
                          env.mem.issued[n].data[0][63:32], env.mem.issued[n].aw_valid_cycle,
                          "after the SLVERR taken in cycle", error_burst.b_cycle));

    // Entries 2 and 3 answer while stopped
    release_responses(env, 8);
    env.wait_cycles(100);
    lmk_check(env.mem.held() == 0 && env.mem.outstanding() == 0, "responses still held");
    lmk_sys_tests::expect_read(env, R_REC_STATUS, 32'h3, "REC_STATUS stopped and idle");
    lmk_sys_tests::expect_read(env, R_REC_WR_INDEX, 1, "REC_WR_INDEX after the error");
    want = '{default: 0};
    want[REC_EVENT] = 3;
    expect_drops(env, want, "after the error");
    env.host.drain(recs);
    lmk_check(recs.size() == 1, $sformatf("%0d records published before the error, expected 1", recs.size()));
    if (recs.size() > 0) check_event(recs[0], 0, expected[0], "entry 0");

    // The records not issued are written after the restart, the oldest first
    @(negedge env.tb.clk);
    env.mem.b_gate = 1'b0;
    recs.delete();
    restart(env);
    env.wait_cycles(400);
    env.host.drain(recs);
    lmk_check(recs.size() == 4, $sformatf("%0d records after the restart, expected 4", recs.size()));
    foreach (recs[k]) begin
      lmk_check(recs[k].index == k, $sformatf("record %0d after the restart read from entry %0d", k,
                                              recs[k].index));
      if (4 + k < expected.size()) check_event(recs[k], 4 + k, expected[4 + k],
                                               $sformatf("entry %0d after the restart", k));
    end
    lmk_sys_tests::expect_read(env, R_REC_STATUS, 32'h2, "REC_STATUS after the restart");
    lmk_sys_tests::expect_read(env, R_REC_NEXT_SEQ, 8, "REC_NEXT_SEQ at the end");
    expect_drops(env, want, "at the end");
    lmk_sys_tests::report(env, "sys_rec_error_issue", start);
  endtask

  // ERROR RESPONSE AND RING SPACE IN ONE CYCLE
  // A ring of four entries holds three bursts in flight and stops the fourth. Each round publishes
  // entry 0, then writes REC_RD_INDEX 1 to free entry 3 and answers entry 1 SLVERR a chosen number
  // of cycles before or after the start of that write. The sweep runs from an error well before
  // the new read index reaches the writer to one well after it, so one round has both in the same
  // cycle, whatever the latency from the register to the writer.
  static task sys_rec_error_space(lmk_env env);
    lmk_strobe_log log = new();
    lmk_rec_edge expected[$];
    lmk_record recs[$];
    bit [31:0] base = 32'h00A0_0000;
    longint unsigned start;
    int unsigned first;
    int unsigned want[REC_TYPES];
    int unsigned dropped;
    int unsigned published;
    int unsigned quiet_rounds;
    int unsigned early_rounds;
    bit [31:0] next_seq;
    bit [31:0] created;
    int rounds = 16;

    env.max_cycles = 200_000;
    lmk_sys_tests::bring_up(env, log);
    start = env.cycle();
    env.host.setup_ring(base, 4);
    env.host.write(R_EVENT_CTRL, 32'h31);
    hold_responses(env);
    first = env.mem.bursts;
    env.mem.inject_error(first + 1, 2'b10);
    edges(env, log, 72, 24, expected);
    env.wait_cycles(200);
    next_seq = 0;

    for (int round = 0; round < rounds; round++) begin
      int lead = round - 4;
      int unsigned round_first;
      lmk_axi_burst error_burst;
      longint unsigned write_b;
      int unsigned extra;
      bit early;
      lmk_record entry;
      bit [31:0] last_seq;

      // Three bursts in flight, the ring full
      round_first = env.mem.issued.size() - 3;
      lmk_check(env.mem.held() == 3 && env.mem.outstanding() == 3,
                $sformatf("lead %0d: %0d bursts held, expected 3 in a ring of 4", lead, env.mem.held()));
      release_responses(env, 1);
      env.wait_cycles(30);
      lmk_check(env.mem.issued.size() == round_first + 3,
                $sformatf("lead %0d: a burst issued into a full ring", lead));
      entry = env.host.entry(0);
      if (next_seq < expected.size()) check_event(entry, next_seq, expected[next_seq],
                                                  $sformatf("lead %0d entry 0", lead));
      published++;

      // New read index and the SLVERR, lead cycles apart
      fork
        begin
          @(negedge env.tb.clk);
          if (lead < 0) repeat (-lead) @(negedge env.tb.clk);
          env.host.write(R_REC_RD_INDEX, 1);
        end
        begin
          @(negedge env.tb.clk);
          if (lead > 0) repeat (lead) @(negedge env.tb.clk);
          env.mem.b_release = 1;
        end
      join
      write_b = env.axil.last_b_cycle;
      env.wait_cycles(40);
      error_burst = env.mem.issued[round_first + 1];
      extra = env.mem.issued.size() - (round_first + 3);
      lmk_check(error_burst.b_cycle != 0 && error_burst.resp == 2'b10,
                $sformatf("lead %0d: SLVERR of entry 1 not taken", lead));
      lmk_check(extra <= 1, $sformatf("lead %0d: %0d bursts issued past a ring of 4", lead, extra));
      last_seq = error_burst.data[0][63:32] + 1;
      for (int n = round_first + 3; n < env.mem.issued.size(); n++) begin
        lmk_axi_burst burst = env.mem.issued[n];
        if (burst.aw_valid_cycle > error_burst.b_cycle)
          lmk_fail($sformatf("lead %0d: AWVALID for entry %0d (seq %0d) rose in cycle %0d, %s %0d, %s %0d",
                             lead, (burst.addr - base) / 64, burst.data[0][63:32], burst.aw_valid_cycle,
                             "after the SLVERR taken in cycle", error_burst.b_cycle,
                             "REC_RD_INDEX write answered in cycle", write_b));
        else last_seq = burst.data[0][63:32];
      end
      early = extra > 0 && env.mem.issued[round_first + 3].aw_valid_cycle <= error_burst.b_cycle;
      if (extra == 0) quiet_rounds++;
      if (early) early_rounds++;
      $display("lead %0d: SLVERR taken in cycle %0d, REC_RD_INDEX answered in cycle %0d (%0d), entry 3 %s",
               lead, error_burst.b_cycle, write_b, longint'(error_burst.b_cycle) - longint'(write_b),
               extra == 0 ? "not issued" :
               $sformatf("issued with AWVALID in cycle %0d", env.mem.issued[round_first + 3].aw_valid_cycle));

      // The rest answer while stopped, then the restart
      release_responses(env, 8);
      env.wait_cycles(40);
      lmk_check(env.mem.outstanding() == 0, $sformatf("lead %0d: responses still held", lead));
      lmk_sys_tests::expect_read(env, R_REC_STATUS, 32'h3, $sformatf("lead %0d: REC_STATUS", lead));
      lmk_sys_tests::expect_read(env, R_REC_WR_INDEX, 1, $sformatf("lead %0d: REC_WR_INDEX", lead));
      dropped += early ? 3 : 2;
      next_seq = last_seq + 1;
      release_responses(env, 0);
      if (round + 1 < rounds) env.mem.inject_error(env.mem.bursts + 1, 2'b10);
      else env.mem.b_gate = 1'b0;
      restart(env);
      env.wait_cycles(60);
    end

    // Coverage of the sweep
    lmk_check(quiet_rounds > 0 && early_rounds > 0,
              $sformatf("%0d rounds without the fourth burst and %0d with it before the error, %s",
                        quiet_rounds, early_rounds, "so the sweep does not reach both sides"));

    // The rest in order
    recs.delete();
    repeat (20) begin
      env.wait_cycles(200);
      env.host.drain(recs);
    end
    foreach (recs[k]) begin
      bit [31:0] seq = next_seq + k;
      if (seq < expected.size())
        check_event(recs[k], seq, expected[seq], $sformatf("record %0d after the sweep", k));
      else lmk_fail($sformatf("record %s past the %0d edges", recs[k].sprint(), expected.size()));
    end
    published += recs.size();
    env.host.read(R_REC_NEXT_SEQ, created);
    lmk_check(created == expected.size(), $sformatf("REC_NEXT_SEQ %0d after %0d edges", created,
                                                    expected.size()));
    lmk_check(next_seq + recs.size() == expected.size(),
              $sformatf("records end at seq %0d, expected %0d", next_seq + recs.size(), expected.size()));
    want = '{default: 0};
    want[REC_EVENT] = dropped;
    expect_drops(env, want, "after the sweep");
    lmk_check(published + dropped == created, $sformatf("%0d published and %0d dropped of %0d", published,
                                                        dropped, created));
    $display("sweep: %0d rounds, %0d without the fourth burst, %0d with it before the error, %0d dropped",
             rounds, quiet_rounds, early_rounds, dropped);
    lmk_sys_tests::report(env, "sys_rec_error_space", start);
  endtask

  // DIFF RECORDS DROPPED
  // One enabled pair of idle slots gives one DIFF record behind every TIC record. The DIFF record
  // is dropped by an error response, by a restart and at a full FIFO, and each drop counts under
  // type 8 alone.
  static task tic(lmk_env env, lmk_strobe_log log, ref longint unsigned times[$]);
    longint unsigned n;
    env.host.write(R_TIC_CTRL, 32'h2);
    n = log.sample_count(env.axil.last_b_cycle);
    times.push_back(4 * ((n + 8 + 3) / 4));
    env.wait_cycles(2500);
  endtask

  static function void check_tic(lmk_record r, bit [31:0] seq, longint unsigned t, int unsigned number,
                                 string what);
    lmk_check(r.type_ == REC_TIC && r.seq == seq && r.slot == 8'hFF && r.aux == 16'(number) &&
              r.time_ == t[47:0] && r.word64(0) == t && r.flags == 16'h2,
              $sformatf("%s: %s, expected TIC %0d seq %0d at %0d", what, r.sprint(), number, seq, t));
  endfunction

  // Entry 0 of slots 0 and 1, neither latched nor locked: MISSING, UNLOCKED, UNDECIDED and FRESH
  static function void check_diff(lmk_record r, bit [31:0] seq, longint unsigned t, int unsigned number,
                                  string what);
    bit ok;
    ok = r.type_ == REC_DIFF && r.seq == seq && r.slot == 8'hFF && r.aux == 16'(number) &&
         r.time_ == t[47:0] && r.flags == 16'h9 && r.word[0] == 0 && r.word[1] == 32'h0000_B400 &&
         r.word[2] == 0;
    for (int w = 3; w < 12; w++) ok &= r.word[w] == 0;
    lmk_check(ok, $sformatf("%s: %s, expected DIFF %0d seq %0d at %0d with one MISSING result", what,
                            r.sprint(), number, seq, t));
  endfunction

  static task sys_rec_drop_diff(lmk_env env);
    lmk_strobe_log log = new();
    lmk_rec_edge expected[$];
    lmk_record recs[$];
    longint unsigned times[$];
    longint unsigned start;
    int unsigned first;
    int unsigned want[REC_TYPES];
    int unsigned drops[REC_TYPES];
    int unsigned total;
    bit [31:0] created;

    env.max_cycles = 100_000;
    lmk_sys_tests::bring_up(env, log);
    start = env.cycle();
    env.host.setup_ring(32'h00B0_0000, 256);
    env.host.write(R_ATT_PAIR_BASE, 32'h8000_0100);
    want = '{default: 0};

    // Error response on the DIFF burst
    hold_responses(env);
    first = env.mem.bursts;
    env.mem.inject_error(first + 1, 2'b10);
    tic(env, log, times);
    lmk_check(env.mem.held() == 2, $sformatf("%0d bursts held after a TIC with one pair, expected 2",
                                             env.mem.held()));
    if (env.mem.issued.size() >= first + 2)
      lmk_check(env.mem.issued[first + 1].data[0][7:0] == 8'(REC_DIFF),
                $sformatf("second burst of the TIC carries type %0d, expected DIFF",
                          env.mem.issued[first + 1].data[0][7:0]));
    release_responses(env, 2);
    env.wait_cycles(50);
    lmk_sys_tests::expect_read(env, R_REC_STATUS, 32'h3, "REC_STATUS after the SLVERR");
    want[REC_DIFF]++;
    expect_drops(env, want, "DIFF record answered SLVERR");
    env.host.drain(recs);
    lmk_check(recs.size() == 1, $sformatf("%0d records published before the error, expected 1", recs.size()));
    if (recs.size() > 0) check_tic(recs[0], 0, times[0], 1, "TIC before the error");

    // Restart with the TIC and DIFF bursts in flight
    release_responses(env, 0);
    restart(env);
    env.wait_cycles(50);
    lmk_sys_tests::expect_read(env, R_REC_STATUS, 32'h2, "REC_STATUS after the first restart");
    tic(env, log, times);
    lmk_check(env.mem.held() == 2, $sformatf("%0d bursts held after the second TIC, expected 2",
                                             env.mem.held()));
    restart(env);
    release_responses(env, 2);
    env.wait_cycles(50);
    lmk_sys_tests::expect_read(env, R_REC_STATUS, 32'h2, "REC_STATUS after the second restart");
    lmk_sys_tests::expect_read(env, R_REC_WR_INDEX, 0, "REC_WR_INDEX after the second restart");
    want[REC_TIC]++;
    want[REC_DIFF]++;
    expect_drops(env, want, "TIC and DIFF records in flight at a restart");
    env.mem.b_gate = 1'b0;

    // A full FIFO of EVENT records
    env.host.write(R_REC_CTRL, 32'h0);
    env.host.write(R_EVENT_CTRL, 32'h31);
    edges(env, log, 128, 24, expected);
    env.wait_cycles(200);
    lmk_sys_tests::expect_read(env, R_REC_NEXT_SEQ, 4 + 128, "REC_NEXT_SEQ with a full FIFO");
    tic(env, log, times);
    lmk_sys_tests::expect_read(env, R_REC_NEXT_SEQ, 4 + 128 + 2, "REC_NEXT_SEQ after a TIC at a full FIFO");
    want[REC_TIC]++;
    want[REC_DIFF]++;
    expect_drops(env, want, "TIC and DIFF records at a full FIFO");

    // Drain, then a TIC and its DIFF record pass
    recs.delete();
    env.host.write(R_REC_CTRL, 32'h1);
    repeat (10) begin
      env.wait_cycles(300);
      env.host.drain(recs);
    end
    tic(env, log, times);
    env.host.drain(recs);
    lmk_check(recs.size() == 130, $sformatf("%0d records after the FIFO filled, expected 130", recs.size()));
    foreach (recs[k]) if (k < 128) check_event(recs[k], 4 + k, expected[k], $sformatf("EVENT %0d", k));
    if (recs.size() >= 130) begin
      check_tic(recs[128], 134, times[3], 4, "TIC after the drain");
      check_diff(recs[129], 135, times[3], 4, "DIFF after the drain");
    end

    // Every record is published or dropped, and each drop counted once
    read_drops(env, drops);
    foreach (drops[t]) total += drops[t];
    env.host.read(R_REC_NEXT_SEQ, created);
    lmk_check(created == 136, $sformatf("REC_NEXT_SEQ %0d, expected 136", created));
    lmk_check(total == created - 1 - recs.size(),
              $sformatf("REC_DROPS sum to %0d for %0d drops", total, created - 1 - recs.size()));
    expect_drops(env, want, "at the end");
    lmk_sys_tests::report(env, "sys_rec_drop_diff", start);
  endtask

`ifndef LMK_NO_TRACK
  // DUMP RECORDS DROPPED
  // With the writer disabled, 128 EVENT records fill the FIFO and eight GLONASS slots dump into it,
  // so every dump is dropped at the intake. No pair is enabled, so no DIFF record exists. Then the
  // writer drops dumps by an error response, while stopped and at a restart.
  static task sys_rec_drop_dump(lmk_env env);
    lmk_track_bench bench = new(env, "sys_rec_drop_dump");
    lmk_strobe_log log = new();
    lmk_rec_edge expected[$];
    lmk_record recs[$];
    longint start_block;
    longint unsigned start;
    longint unsigned quiet;
    int unsigned want[REC_TYPES];
    int unsigned drops[REC_TYPES];
    int unsigned model_dumps;
    int unsigned total;
    int unsigned first;
    int unsigned writer_types[REC_TYPES];
    bit [31:0] created;
    int unsigned slots[8] = '{20, 21, 22, 23, 24, 25, 26, 27};

    env.max_cycles = 900_000;
    void'(bench.add_glo(1, 0.0, 0.0));
    void'(bench.add_glo(-3, 200.0, 0.0));
    bench.setup(1'b0);
    env.fe.add_listener(log);
    start = env.cycle();

    // FIFO full of EVENT records
    env.host.write(R_REC_CTRL, 32'h0);
    env.host.write(R_EVENT_CTRL, 32'h31);
    edges(env, log, 128, 24, expected);
    env.wait_cycles(200);
    lmk_sys_tests::expect_read(env, R_REC_NEXT_SEQ, 128, "REC_NEXT_SEQ with a full FIFO");
    want = '{default: 0};
    expect_drops(env, want, "with a full FIFO");

    // Eight slots dump into the full FIFO
    start_block = bench.block_ahead(BAND_GLO, 12);
    foreach (slots[k]) bench.arm_slot(slots[k], bench.from_truth(k % 2, k / 2, start_block, 1));
    do begin
      env.wait_cycles(2000);
      bench.model.advance(env.cycle());
      model_dumps = 0;
      quiet = 0;
      foreach (slots[k])
        for (int r = 0; r < bench.model.expect_slot[slots[k]].size(); r++) begin
          model_dumps++;
          if (bench.model.expect_slot[slots[k]][r].cycle > quiet)
            quiet = bench.model.expect_slot[slots[k]][r].cycle;
        end
    end while (model_dumps < 15 || env.cycle() < quiet + 20_000);

    // Counted halfway between two dumps, so the model's count is settled
    read_drops(env, drops);
    env.host.read(R_REC_NEXT_SEQ, created);
    bench.model.advance(env.cycle());
    model_dumps = 0;
    foreach (slots[k])
      for (int r = 0; r < bench.model.expect_slot[slots[k]].size(); r++) begin
        lmk_check(bench.model.expect_slot[slots[k]][r].kind == REC_DUMP,
                  $sformatf("slot %0d: %s", slots[k], bench.model.expect_slot[slots[k]][r].describe()));
        model_dumps++;
      end
    total = 0;
    foreach (drops[t]) total += drops[t];
    $display("at the full FIFO: %0d records created, %0d dumps in the model, REC_DROPS %p", created,
             model_dumps, drops);
    lmk_check(drops[REC_DUMP] == model_dumps,
              $sformatf("REC_DROPS[0] = %0d, the model dumped %0d", drops[REC_DUMP], model_dumps));
    lmk_check(drops[REC_DIFF] == 0, $sformatf("REC_DROPS[8] = %0d with no pair enabled", drops[REC_DIFF]));
    lmk_check(total == created - 128, $sformatf("REC_DROPS sum to %0d for %0d drops", total, created - 128));

    // Publish the EVENT records
    env.host.write(R_REC_CTRL, 32'h1);
    repeat (10) begin
      env.wait_cycles(300);
      env.host.drain(recs);
    end
    foreach (recs[k]) if (k < 128) check_event(recs[k], k, expected[k], $sformatf("EVENT %0d", k));
    lmk_check(recs.size() == 128, $sformatf("%0d records published, expected the 128 EVENT records",
                                            recs.size()));

    // Next batch of dumps: OKAY, SLVERR, two answered while stopped, then four in flight at a
    // restart
    hold_responses(env);
    first = env.mem.bursts;
    env.mem.inject_error(first + 1, 2'b10);
    begin
      int unsigned batch = model_dumps + 8;
      while (model_dumps < batch && env.cycle() < start + 850_000) begin
        env.wait_cycles(500);
        bench.model.advance(env.cycle());
        model_dumps = 0;
        foreach (slots[k]) model_dumps += bench.model.expect_slot[slots[k]].size();
      end
    end
    env.wait_cycles(3000);
    lmk_check(env.mem.held() == 4, $sformatf("%0d bursts held with a batch of dumps, expected 4",
                                             env.mem.held()));
    release_responses(env, 2);
    env.wait_cycles(50);
    lmk_sys_tests::expect_read(env, R_REC_STATUS, 32'h1, "REC_STATUS after the SLVERR");
    recs.delete();
    env.host.drain(recs);
    lmk_check(recs.size() == 1, $sformatf("%0d records published before the SLVERR, expected 1",
                                          recs.size()));
    restart(env);
    release_responses(env, 2);
    env.wait_cycles(50);
    lmk_check(env.mem.held() == 4, $sformatf("%0d bursts held after the first restart, expected 4",
                                             env.mem.held()));
    restart(env);
    release_responses(env, 4);
    env.wait_cycles(50);
    lmk_sys_tests::expect_read(env, R_REC_STATUS, 32'h2, "REC_STATUS after the second restart");
    lmk_check(env.mem.issued.size() == first + 8 && env.mem.outstanding() == 0,
              $sformatf("%0d bursts issued for the batch of eight dumps, %0d in flight",
                        env.mem.issued.size() - first, env.mem.outstanding()));

    // Bursts 1 to 7 of the batch are dropped, each under the type it carries
    writer_types = '{default: 0};
    for (int n = first + 1; n < first + 8 && n < env.mem.issued.size(); n++) begin
      bit [7:0] kind = env.mem.issued[n].data[0][7:0];
      lmk_check(kind < REC_TYPES, $sformatf("burst %0d carries type %0d", n, kind));
      if (kind < REC_TYPES) writer_types[kind]++;
    end
    $display("dropped at the writer by type: %p", writer_types);
    lmk_check(writer_types[REC_DUMP] > 0, "no DUMP record dropped at the writer");
    foreach (want[t]) want[t] = drops[t] + writer_types[t];
    expect_drops(env, want, "after the drops at the writer");
    env.mem.b_gate = 1'b0;

    // Stop the slots and count once more
    foreach (slots[k]) begin
      bit [1:0] resp;
      env.host.disable_slot(slots[k], resp);
      bench.model.disable_slot(slots[k], env.axil.last_b_cycle);
    end
    env.wait_cycles(3000);
    repeat (3) begin
      env.host.drain(recs);
      env.wait_cycles(500);
    end
    read_drops(env, drops);
    env.host.read(R_REC_NEXT_SEQ, created);
    total = 0;
    foreach (drops[t]) total += drops[t];
    lmk_check(drops[REC_DIFF] == 0, $sformatf("REC_DROPS[8] = %0d at the end", drops[REC_DIFF]));
    lmk_check(total == created - 128 - recs.size(),
              $sformatf("REC_DROPS sum to %0d for %0d drops", total, created - 128 - recs.size()));
    lmk_sys_tests::report(env, "sys_rec_drop_dump", start);
  endtask
`endif

endclass
