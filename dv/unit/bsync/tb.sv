// Unit testbench of bit synchronization, driven by dumps built from known bit streams.
module tb;
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_rec_pkg::*;
  import bsync_tb_pkg::*;

  localparam longint unsigned WATCHDOG_DEFAULT = 2_000_000;
  localparam int RUN_MS = 4600;
  localparam int TICK_CYCLES = 40;
  localparam int BURST_FROM = 2700;  // earliest tick of the burst
  localparam longint WRAP = 64'h1_0000_0000;
  localparam longint SAMPLES_PER_MS = 40000;
  localparam int QUEUE_RECORDS = 65;  // records the queue holds, the head included
  localparam int FULL_HOLD_MS = 10;  // ticks the full queue is held
  localparam int FILL_LIMIT_MS = 250;  // ticks after the burst to fill the queue
  localparam int WRAP_SLOT = 47;  // commits across the epoch wrap
  localparam int WRAP_EDGE = 6;  // 2^32 - 10 is a bit edge
  localparam int HOLD_READY_SLOT = 40;  // re-armed while its commit waits for ready
  localparam int HOLD_RSP_SLOT = 43;  // re-armed while its commit waits for its response
  localparam int FILL_ONLY[12] = '{0, 1, 2, 4, 7, 9, 10, 11, 13, 14, 15, 16};

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "lmk_watchdog.svh"

  dump_t        dump;
  logic         dump_take;
  bsync_cfg_t   cfg;
  mode_commit_t commit;
  logic         commit_ready;
  commit_rsp_t  commit_rsp;
  rec_t         rec;
  logic         rec_valid;
  logic         rec_ready;
  unit_req_t    reg_req;
  logic         reg_req_ready;
  unit_rsp_t    reg_rsp;
  logic         init_done;
  logic         sync;

  lmk_bsync dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dump_i         (dump),
      .dump_take_i    (dump_take),
      .cfg_i          (cfg),
      .commit_o       (commit),
      .commit_ready_i (commit_ready),
      .commit_rsp_i   (commit_rsp),
      .rec_o          (rec),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .reg_req_i      (reg_req),
      .reg_req_ready_o(reg_req_ready),
      .reg_rsp_o      (reg_rsp),
      .init_done_o    (init_done),
      .sync_o         (sync)
  );

  // SLOT SET-UP
  typedef struct {
    bit active;
    bit glo;
    int generation;
    int frame;          // ms-in-bit of epoch e is (e + frame) mod 20 before alignment
    int bit_edge;       // epoch count mod 20 of every true bit edge
    int amplitude;      // prompt per ms, its sign is the carrier phase ambiguity
    int noise;          // prompt noise per ms, standard deviation
    bit mode_hw;
    bit refuse;
    int mark_flips;     // time-mark symbols sent inverted
    int restart_ms;     // tick of a re-arm with the next generation, 0 = none
    bit start_wipe;     // armed with the wipe set, as a clone of a synchronized slot is
    bit start_aligned;  // armed with ms-in-bit 0 at the bit edge
    int status_ms;      // tick of a STATUS dump, 0 = none
    int data_slot;      // slots with the same data slot send the same bits
    int host_ms;        // tick of a host mode update at a bit edge, 0 = none
    int host_len;
    int host_partial;
    bit host_wipe;
    int host_offset;    // target epochs after the bit edge
  } slot_setup_t;

  typedef struct {
    longint    epoch;        // epoch count of the next epoch sample
    longint    start;        // epoch of the running integration's start
    int        int_len;
    int        partial;
    bit        wipe;
    bit        aligned;
    longint    align_epoch;
    bit        first;
    bit        stopped;
    longint    total;
    longint    part;
    bit        part_taken;
    bit        pending;
    ctx_mode_t update;
  } engine_t;

  slot_setup_t setup[NUM_SLOT];
  engine_t engine[NUM_SLOT];
  slot_model model[NUM_SLOT];
  tb_cfg_t tcfg;
  int errors;
  int salt;  // changes the data bits with the seed
  int tick;
  int long_leads;  // commits whose target is 20 or more epochs after their dump
  bit pair_held;
  int release_tick;
  int sync_seen;
  int sync_expected;
  int commits[NUM_SLOT];
  int symbol_checks;
  int records_seen;
  bit rec_hold;
  int burst_ms;  // the next dump of every slot is invalid, so every batch is sent
  bit burst_due[NUM_SLOT];
  int held_records;
  int rearm_records;  // records of slot 20 queued when it is re-armed
  tb_dump_t last_dump[NUM_SLOT];
  longint last_start[NUM_SLOT];
  bit fill_slot[NUM_SLOT];  // GPS slots broken on purpose to fill the record queue
  int full_tick;  // tick at which the queue held QUEUE_RECORDS records, -1 before
  int wrap_commits;  // commits issued before the wrap for a target after it
  bit ready_held;  // commit_ready is held low for HOLD_READY_SLOT
  bit held_once[NUM_SLOT];
  int ready_release_tick;
  int rearm_in_flight;  // re-arms that found their commit before its handshake or response

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  // SIGNAL
  // Data bit j of a slot, from a hash so that every bit is fixed by the slot and generation
  function automatic int data_bit(int slot, int generation, longint j);
    longint h = (j + 7919 * setup[slot].data_slot + 104729 * generation + salt) * 2654435761;
    // The wrap slot's data changes at every bit edge from one bit on, so its sixth edge count,
    // which declares the edge, falls on the bit edge 10 epochs before the wrap.
    longint first = (WRAP - 10 - WRAP_EDGE) / 20 - 6;
    if (slot == WRAP_SLOT) return (j > first) ? int'((j - first) % 2) : 0;
    return int'((h >> 13) & 1);
  endfunction

  // Transmitted level of ms k, before any wipe: data bits with the meander for GLONASS,
  // and every 100th GLONASS bit period closes a string with the time mark.
  function automatic int level(int slot, int generation, longint k);
    longint j = (k - setup[slot].bit_edge) / 20;
    int in_bit = mod20(k - setup[slot].bit_edge);
    int half = in_bit / 10;
    int value;
    if (!setup[slot].glo) return data_bit(slot, generation, j) ? 1 : -1;
    if (mod_string(j) >= 85) begin
      int symbol = 2 * (mod_string(j) - 85) + half;
      int flip = flip_index(symbol) < setup[slot].mark_flips;
      value = mark_bits[symbol] ? 1 : -1;
      return flip ? -value : value;
    end
    value = data_bit(slot, generation, j) ? 1 : -1;
    return half ? -value : value;
  endfunction

  function automatic int mod_string(longint j);
    longint r = j % 100;
    return int'((r < 0) ? r + 100 : r);
  endfunction

  // Time-mark symbols that a slot sends inverted, in order
  function automatic int flip_index(int symbol);
    case (symbol)
      3: return 0;
      11: return 1;
      20: return 2;
      27: return 3;
      default: return MARK_LEN;
    endcase
  endfunction

  function automatic int gauss(int sigma);
    int total = 0;
    for (int i = 0; i < 12; i++) total += int'($urandom_range(0, 9999));
    return ((total - 60000) * sigma) / 10000;
  endfunction

  function automatic int ms_of(int slot, longint e);
    if (engine[slot].aligned) return mod20(e - engine[slot].align_epoch);
    return mod20(e + setup[slot].frame);
  endfunction

  // The bus carries epoch counts modulo 2^32, the testbench counts on.
  function automatic longint epoch_after(longint base, logic [31:0] value);
    logic [31:0] ahead = value - base[31:0];
    return base + longint'(ahead);
  endfunction

  function automatic longint epoch_before(longint base, logic [31:0] value);
    logic [31:0] back = base[31:0] - value;
    return base - longint'(back);
  endfunction

  // The ms-in-bit of the bit edge when the search started
  function automatic int sent_edge(int slot);
    return setup[slot].start_aligned ? 0 : mod20(setup[slot].bit_edge + setup[slot].frame);
  endfunction

  // ENGINE
  // Steps one slot by one ms and returns a dump when an epoch sample ends an integration.
  function automatic bit engine_step(int slot, output tb_dump_t d);
    longint e = engine[slot].epoch;
    int p = setup[slot].amplitude * level(
        slot, setup[slot].generation, e
    ) + gauss(
        setup[slot].noise
    );
    bit update_now;
    int ended_len;
    if (engine[slot].wipe && setup[slot].glo && ms_of(slot, e) >= 10) p = -p;
    engine[slot].total += p;
    engine[slot].epoch = e + 1;
    if (engine[slot].partial != 0 && engine[slot].epoch - engine[slot].start == engine[slot].partial) begin
      engine[slot].part = engine[slot].total;
      engine[slot].part_taken = 1;
    end
    update_now = engine[slot].pending && (32'(engine[slot].epoch) == engine[slot].update.target);
    if (!update_now && engine[slot].epoch - engine[slot].start != engine[slot].int_len) return 0;

    ended_len = int'(engine[slot].epoch - engine[slot].start);
    d.status = 0;
    d.slot = slot;
    d.generation = setup[slot].generation;
    d.glo = setup[slot].glo;
    d.first = engine[slot].first;
    d.invalid = 0;
    d.partial_valid = engine[slot].part_taken;
    d.int_len = ended_len;
    d.epoch = engine[slot].epoch;
    d.sample_time = engine[slot].epoch * SAMPLES_PER_MS + slot;
    d.ms_in_bit = ms_of(slot, engine[slot].epoch);
    d.spacing = (slot % 7) + 1;
    d.mode_hw = setup[slot].mode_hw;
    d.prompt = longint'(int'(engine[slot].total));
    d.prompt_partial = engine[slot].part_taken ? longint'(int'(engine[slot].part)) : 0;
    if (update_now) begin
      engine[slot].int_len = engine[slot].update.int_len;
      engine[slot].partial = engine[slot].update.partial;
      engine[slot].wipe = engine[slot].update.wipe;
      engine[slot].aligned = 1;
      engine[slot].align_epoch = engine[slot].epoch;
      engine[slot].pending = 0;
    end
    d.set_len = engine[slot].int_len;
    d.set_partial = engine[slot].partial;
    d.wipe = engine[slot].wipe;
    d.profile = update_now ? engine[slot].update.profile : 0;
    engine[slot].first = 0;
    engine[slot].start = engine[slot].epoch;
    engine[slot].total = 0;
    engine[slot].part = 0;
    engine[slot].part_taken = 0;
    return 1;
  endfunction

  function automatic void arm(int slot, longint epoch);
    engine[slot].epoch = epoch;
    engine[slot].start = epoch;
    engine[slot].int_len = 1;
    engine[slot].partial = 0;
    engine[slot].wipe = setup[slot].start_wipe;
    engine[slot].aligned = setup[slot].start_aligned;
    engine[slot].align_epoch = setup[slot].bit_edge;
    engine[slot].first = 1;
    engine[slot].stopped = 0;
    engine[slot].total = 0;
    engine[slot].part = 0;
    engine[slot].part_taken = 0;
    engine[slot].pending = 0;
  endfunction

  // A mode update of a software-owned slot, aligned to a bit edge at least 25 epochs ahead
  function automatic void host_update(int slot);
    longint target = engine[slot].epoch + 25;
    while (mod20(target - setup[slot].bit_edge - setup[slot].host_offset) != 0) target++;
    engine[slot].pending = 1;
    engine[slot].update = '0;
    engine[slot].update.target = 32'(target);
    engine[slot].update.align = 1'b1;
    engine[slot].update.int_len = 5'(setup[slot].host_len);
    engine[slot].update.partial = 5'(setup[slot].host_partial);
    engine[slot].update.wipe = setup[slot].host_wipe;
  endfunction

  function automatic dump_t to_bus(tb_dump_t d);
    dump_t b;
    logic [1023:0] filler;
    for (int i = 0; i < 1024; i += 32) filler[i+:32] = $urandom;
    b = dump_t'(filler[$bits(dump_t)-1:0]);
    b.valid = 1'b1;
    b.kind = d.status ? DUMP_KIND_STATUS : DUMP_KIND_DUMP;
    b.slot = SLOT_W'(d.slot);
    b.generation = GEN_W'(d.generation);
    b.band = d.glo ? BAND_GLO : BAND_GPS;
    b.sample_time = TIME_W'(d.sample_time);
    b.epoch = EPOCH_W'(d.epoch);
    b.int_len = LEN_W'(d.int_len);
    b.flags = '0;
    b.flags.first = d.first;
    b.flags.invalid = d.invalid;
    b.flags.partial_valid = d.partial_valid;
    b.setting = '0;
    b.setting.mode_hw = d.mode_hw;
    b.setting.ms_in_bit = MS_W'(d.ms_in_bit);
    b.setting.int_len = LEN_W'(d.set_len);
    b.setting.spacing = SPACING_W'(d.spacing);
    b.setting.partial = LEN_W'(d.set_partial);
    b.setting.wipe = d.wipe;
    b.setting.profile = PROFILE_W'(d.profile);
    b.total.p_i = ACC_W'(d.prompt);
    b.partial.p_i = ACC_W'(d.prompt_partial);
    if (d.status) begin
      b.setting = '0;
      b.status  = STATUS_DISABLED;
    end
    return b;
  endfunction

  // BUS DRIVER
  // Sends a burst, with some cycles that offer a dump the record unit does not take.
  task automatic send(tb_dump_t list[$]);
    foreach (list[i]) begin
      int r;
      if ($urandom_range(0, 9) == 0) begin
        dump <= to_bus(list[i]);
        dump_take <= 1'b0;
        @(posedge clk);
      end
      dump <= to_bus(list[i]);
      dump_take <= 1'b1;
      r = model[list[i].slot].take(list[i], tcfg);
      if (r & 1) sync_expected++;
      // The first commit of this slot finds ready low and waits through the slot's re-arm.
      if (list[i].slot == HOLD_READY_SLOT && model[HOLD_READY_SLOT].commit == 1 &&
          !held_once[HOLD_READY_SLOT]) begin
        held_once[HOLD_READY_SLOT] = 1;
        ready_held = 1;
        ready_release_tick = tick + 4;
        setup[HOLD_READY_SLOT].restart_ms = tick + 2;
      end
      if (r & 2) sync_expected++;
      if (!list[i].status) last_dump[list[i].slot] = list[i];
      @(posedge clk);
    end
    dump.valid <= 1'b0;
    dump_take  <= 1'b0;
  endtask

  // COMMIT PORT
  // A commit is checked against the model in its first cycle on the port, when the unit has
  // issued it, and the scheduler's part starts at the handshake.
  int rsp_delay;
  bit rsp_pending;
  bit rsp_refused;
  int commit_slot;
  int commit_generation;
  bit commit_checked;

  always @(posedge clk) begin
    commit_rsp <= '0;
    if (rsp_pending && tick >= release_tick) begin
      if (rsp_delay == 0) begin
        // The scheduler refuses a commit whose slot was re-armed since.
        rsp_refused = setup[commit_slot].refuse ||
                      (commit_generation != setup[commit_slot].generation);
        commit_rsp.valid   <= 1'b1;
        commit_rsp.refused <= rsp_refused;
        rsp_pending = 0;
        if (model[commit_slot].commit == 2) model[commit_slot].commit = rsp_refused ? 4 : 3;
        if (!rsp_refused) engine[commit_slot].pending = 1;
      end else begin
        rsp_delay--;
      end
    end
    if (commit.valid && !commit_checked) begin
      ctx_mode_t want;
      automatic int s = int'(commit.slot);
      automatic longint target = epoch_after(last_dump[s].epoch, commit.mode.target);
      commit_checked = 1;
      commits[s]++;
      want = model[s].commit_mode(last_dump[s], tcfg);
      if (model[s].commit != 1)
        fail($sformatf("slot %0d: commit while the model is in state %0d", s, model[s].commit));
      if (commit.generation != GEN_W'(model[s].generation))
        fail($sformatf("slot %0d: commit generation %0d", s, commit.generation));
      if (commit.mode != want)
        fail($sformatf("slot %0d: commit mode %h, expected %h", s, commit.mode, want));
      if (target <= engine[s].epoch || target - last_dump[s].epoch < 2 ||
          target - last_dump[s].epoch > 21)
        fail($sformatf(
             "slot %0d: commit target %0d not ahead of epoch %0d",
             s,
             commit.mode.target,
             engine[s].epoch
             ));
      if (mod20(target - setup[s].bit_edge) != 0)
        fail($sformatf("slot %0d: target %0d is not a bit edge", s, commit.mode.target));
      model[s].commit = 2;
      if (target - last_dump[s].epoch >= 20) long_leads++;
      if (last_dump[s].epoch < WRAP && target >= WRAP) wrap_commits++;
      $display("tick %0d: commit of slot %0d for epoch %0d, %0d after its dump", tick, s,
               commit.mode.target, target - last_dump[s].epoch);
    end
    if (commit.valid && commit_ready) begin
      automatic int s = int'(commit.slot);
      commit_checked = 0;
      commit_slot = s;
      commit_generation = int'(commit.generation);
      rsp_pending = 1;
      rsp_delay = $urandom_range(0, 3);
      engine[s].update = commit.mode;
      // The first commit of the twin slots waits 18 ticks for its response, so the other twin
      // issues its commit from a dump one epoch before a bit edge.
      release_tick = 0;
      if ((s == 5 || s == 6) && !pair_held) begin
        pair_held = 1;
        release_tick = tick + 18;
      end
      // This slot is re-armed while its first commit waits for its response.
      if (s == HOLD_RSP_SLOT && !held_once[s]) begin
        held_once[s] = 1;
        release_tick = tick + 5;
        setup[s].restart_ms = tick + 2;
      end
    end
    if (ready_held && tick >= ready_release_tick) ready_held = 0;
    commit_ready <= !ready_held && ($urandom_range(0, 2) != 0);
  end

  // RECORD SINK
  always @(posedge clk) begin
    rec_ready <= !rec_hold && ($urandom_range(0, 3) != 0);
    if (rst_n && rec_valid && rec_ready) begin
      automatic int s = int'(rec.slot);
      records_seen++;
      if (s >= NUM_SLOT || model[s].expected.size() == 0) begin
        fail($sformatf("unexpected record of slot %0d", s));
      end else begin
        automatic rec_t want = model[s].expected.pop_front();
        if (rec != want) fail($sformatf("slot %0d: record\n  got  %h\n  want %h", s, rec, want));
        check_truth(rec);
      end
    end
  end

  // Every soft value must carry the sign of the symbol that was sent.
  function automatic void check_truth(rec_t r);
    int s = int'(r.slot);
    longint start = epoch_before(engine[s].epoch, r.payload[31:0]);
    int length = setup[s].glo ? 10 : 20;
    last_start[s] = start;
    if (mod20(start - setup[s].bit_edge) != 0)
      fail($sformatf("slot %0d: batch starts off a bit edge", s));
    if (r.sample_time != 48'(start * SAMPLES_PER_MS + s))
      fail($sformatf("slot %0d: batch time", s));
    for (int i = 0; i < int'(r.aux); i++) begin
      longint k = start + i * length;
      // A record queued before a re-arm carries the old generation and its data.
      int sent = level(s, int'(r.flags[9:6]), k) * (setup[s].amplitude < 0 ? -1 : 1);
      int meander = (setup[s].glo && mod20(k - setup[s].bit_edge) >= 10) ? -1 : 1;
      int value = int'($signed(r.payload[64+8*i+:8]));
      symbol_checks++;
      if ((value >= 0 ? 1 : -1) != sent * meander)
        fail($sformatf("slot %0d: symbol %0d of batch at %0d has the wrong sign", s, i, start));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && sync) sync_seen++;
  end

  // RAM WRITES DURING THE CLEAR
  // Dumps wait until init_done, so in the clear after every reset the unit may write zeros to the
  // state RAM only. The RAM write ports are probed, because a stray write before the clear ends
  // shows nowhere else.
  int clear_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_cycles = 0;
    end else if (!init_done) begin
      clear_cycles++;
      if (dut.hist_we !== 1'b0)
        fail($sformatf("histogram RAM write in clear cycle %0d", clear_cycles));
      if (dut.batch_we !== '0)
        fail($sformatf("batch RAM write in clear cycle %0d", clear_cycles));
      if (dut.state_we === 1'b1 && dut.state_wdata !== '0)
        fail($sformatf("state RAM written with a non-zero word in clear cycle %0d", clear_cycles));
    end
  end

  // REGISTER ACCESS
  task automatic read_word(int slot, int word, bit write, output logic [31:0] data,
                           output bit error);
    reg_req.valid <= 1'b1;
    reg_req.slot  <= SLOT_W'(slot);
    reg_req.word  <= 4'(word);
    reg_req.write <= write;
    reg_req.wdata <= 32'hDEAD_BEEF;
    do @(posedge clk); while (!reg_req_ready);
    reg_req.valid <= 1'b0;
    do @(posedge clk); while (!reg_rsp.valid);
    data  = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic check_registers(int slot);
    logic [31:0] data;
    bit error;
    for (int w = 0; w < 4; w++) begin
      read_word(slot, w, 0, data, error);
      if (error || data !== model[slot].reg_word(w)) begin
        fail($sformatf(
             "slot %0d word %0d: read %h error %0d, expected %h",
             slot,
             w,
             data,
             error,
             model[slot].reg_word(
                 w
             )
             ));
      end
    end
  endtask

  // The burst must not break a GLONASS time mark, which takes the last 15 bits of a string and
  // is found on the dump that ends it.
  function automatic int pick_burst();
    for (int t = BURST_FROM; t < RUN_MS - 200; t++) begin
      bit clear = 1;
      foreach (setup[s]) begin
        if (setup[s].active && setup[s].glo) begin
          int j = mod_string((engine[s].epoch + t - setup[s].bit_edge) / 20);
          if (j >= 83 || j == 0) clear = 0;
        end
      end
      if (t <= 3260 && t + FILL_LIMIT_MS + FULL_HOLD_MS >= 3200) clear = 0;
      if (t <= 4000 && t + FILL_LIMIT_MS + FULL_HOLD_MS >= 4000) clear = 0;
      if (clear) return t;
    end
    return -1;
  endfunction

  // FULL RECORD QUEUE
  // After the burst the record sink stays stopped, and GPS slots are broken one dump at a time
  // until exactly QUEUE_RECORDS records wait. A break of a slot whose batch holds symbols sends
  // one record, and no batch reaches 32 symbols while the sink is stopped, so no other record
  // comes. The queue is then held full for FULL_HOLD_MS ticks.
  function automatic void fill_queue();
    int waiting = 0;
    int due = 0;
    foreach (model[s]) waiting += model[s].expected.size();
    foreach (burst_due[s]) begin
      if (burst_due[s] && setup[s].active && !engine[s].stopped) due++;
    end
    if (full_tick < 0 && waiting == QUEUE_RECORDS && due == 0) begin
      full_tick = tick;
      held_records = waiting;
      if (dut.rec_full !== 1'b1)
        fail($sformatf("record queue not full with %0d records waiting", QUEUE_RECORDS));
    end
    if (full_tick >= 0) begin
      if (tick >= full_tick + FULL_HOLD_MS) rec_hold = 0;
      return;
    end
    if (waiting + due > QUEUE_RECORDS) begin
      fail($sformatf("%0d records for a queue of %0d", waiting + due, QUEUE_RECORDS));
      rec_hold = 0;
      return;
    end
    if (tick >= burst_ms + FILL_LIMIT_MS) begin
      fail($sformatf("the record queue holds only %0d records", waiting));
      rec_hold = 0;
      return;
    end
    if (tick <= burst_ms + 20) return;
    foreach (fill_slot[s]) begin
      if (waiting + due >= QUEUE_RECORDS) break;
      if (!fill_slot[s] || burst_due[s] || model[s].batch.size() == 0) continue;
      burst_due[s] = 1;
      due++;
    end
  endfunction

  // RESET IN TRAFFIC
  // Resets the unit in the middle of a burst of dumps. Afterwards no record, SYNC pulse or commit
  // may appear, and every slot must read as after the first reset.
  task automatic reset_in_traffic();
    tb_dump_t burst[$];
    tb_dump_t d;
    int unsigned syncs_before;
    int unsigned records_before;
    for (int ms = 0; ms < 100 && burst.size() < 24; ms++) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (setup[s].active && !engine[s].stopped && engine_step(s, d)) burst.push_back(d);
      end
    end
    if (burst.size() < 24) fail($sformatf("only %0d dumps for the reset in traffic", burst.size()));
    fork
      send(burst);
      repeat (burst.size() / 2) @(posedge clk);
    join_any
    disable fork;

    @(negedge clk);
    rst_n = 1'b0;
    dump = '0;
    dump_take = 1'b0;
    reg_req = '0;
    rsp_pending = 0;
    repeat (3) @(posedge clk);
    for (int s = 0; s < NUM_SLOT; s++) model[s] = new(s);
    syncs_before = sync_seen;
    records_before = records_seen;
    rst_n <= 1'b1;

    fork
      wait (init_done);
      repeat (200) @(posedge clk);
    join_any
    disable fork;
    if (!init_done || clear_cycles != NUM_SLOT)
      fail($sformatf("init_done after %0d cycles of clear, expected %0d", clear_cycles, NUM_SLOT));
    repeat (50) @(posedge clk);
    if (sync_seen != syncs_before || records_seen != records_before || rec_valid)
      fail("SYNC pulse or record after the reset in traffic");
    for (int s = 0; s < NUM_SLOT; s++) check_registers(s);
    $display("reset after %0d of %0d dumps, clear took %0d cycles", burst.size() / 2, burst.size(),
             clear_cycles);
  endtask

  // SCENARIO
  function automatic void add_slot(int slot, bit glo, int amplitude, int frame, int edge_residue,
                                   bit mode_hw, bit refuse, int flips);
    setup[slot].active = 1;
    setup[slot].glo = glo;
    setup[slot].generation = 2 + slot % 5;
    setup[slot].frame = frame;
    setup[slot].bit_edge = edge_residue;
    setup[slot].amplitude = amplitude;
    setup[slot].noise = (slot % 2 == 0) ? 400 : 250;
    setup[slot].mode_hw = mode_hw;
    setup[slot].refuse = refuse;
    setup[slot].mark_flips = flips;
    setup[slot].restart_ms = 0;
    setup[slot].start_wipe = 0;
    setup[slot].start_aligned = 0;
    setup[slot].status_ms = 0;
    setup[slot].data_slot = slot;
    setup[slot].host_ms = 0;
    setup[slot].host_offset = 0;
    if (salt != 0) begin
      setup[slot].frame = $urandom_range(0, 19);
      setup[slot].bit_edge = $urandom_range(0, 19);
    end
    arm(slot, 100000 + 1000 * slot + 3 * slot);
  endfunction

  initial begin
    tb_dump_t burst[$];
    tb_dump_t late[$];
    tb_dump_t d;
    logic [31:0] data;
    bit error;
    int unsigned seed;

    salt = 0;
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
      if (seed != 1) salt = int'($urandom_range(1, 100000));
    end
    errors = 0;
    sync_seen = 0;
    sync_expected = 0;
    symbol_checks = 0;
    records_seen = 0;
    release_tick = 0;
    pair_held = 0;
    long_leads = 0;
    full_tick = -1;
    wrap_commits = 0;
    ready_held = 0;
    ready_release_tick = 0;
    rearm_in_flight = 0;
    tick = 0;
    rsp_pending = 0;
    if (load_mark() != 0) fail("the printed time-mark bits differ from the 1 + x^3 + x^5 sequence");
    for (int s = 0; s < NUM_SLOT; s++) begin
      model[s] = new(s);
      setup[s].active = 0;
      commits[s] = 0;
      fill_slot[s] = 0;
      held_once[s] = 0;
    end

    tcfg.threshold_gps = 4;
    tcfg.margin_gps = 6;
    tcfg.threshold_glo = 10;
    tcfg.margin_glo = 4;
    tcfg.mark_errors = 3;
    tcfg.auto_align = 1;
    tcfg.int_len = 20;
    tcfg.profile = 5;
    cfg = '0;
    cfg.auto_align = 1'b1;
    cfg.int_len = LEN_W'(tcfg.int_len);
    cfg.profile = PROFILE_W'(tcfg.profile);
    cfg.gps_threshold = 16'(tcfg.threshold_gps);
    cfg.gps_margin = 16'(tcfg.margin_gps);
    cfg.glo_threshold = 16'(tcfg.threshold_glo);
    cfg.glo_margin = 16'(tcfg.margin_glo);
    cfg.mark_errors = 5'(tcfg.mark_errors);

    // GPS: tracking, refused, software mode, re-armed. GLONASS: time marks at the limit of the
    // allowed errors, inverted, and one error over the limit.
    add_slot(3, 0, 900, 5, 7, 1, 0, 0);
    add_slot(8, 0, -900, 11, 2, 1, 1, 0);
    add_slot(22, 0, 900, 0, 13, 0, 0, 0);
    add_slot(45, 0, 900, 17, 19, 1, 0, 0);
    add_slot(17, 1, 900, 3, 4, 1, 0, 3);
    add_slot(30, 1, -900, 9, 15, 1, 0, 3);
    add_slot(35, 1, -900, 2, 6, 1, 0, 4);
    // Software-owned GLONASS slots switched by the host: 20 ms split without the wipe, and
    // 5 ms pieces with the wipe.
    add_slot(33, 1, 900, 12, 9, 0, 0, 0);
    add_slot(34, 1, -900, 1, 18, 0, 0, 0);
    setup[33].host_ms = 1300;
    setup[33].host_len = 20;
    setup[33].host_partial = 10;
    setup[33].host_wipe = 0;
    setup[34].host_ms = 1400;
    setup[34].host_len = 5;
    setup[34].host_partial = 0;
    setup[34].host_wipe = 1;
    add_slot(41, 1, 900, 14, 0, 1, 0, 4);
    add_slot(5, 0, 900, 8, 11, 1, 0, 0);
    add_slot(6, 0, 900, 8, 11, 1, 0, 0);
    setup[6] = setup[5];
    setup[5].noise = 60;
    setup[6].noise = 60;
    engine[6] = engine[5];
    // GLONASS slots armed with the wipe on: a clone target aligned to the bit edge, and a host
    // arm that is not.
    add_slot(38, 1, 900, 0, 12, 1, 0, 0);
    setup[38].start_wipe = 1;
    setup[38].start_aligned = 1;
    arm(38, engine[38].epoch);
    add_slot(44, 1, -900, 7, 3, 1, 0, 0);
    setup[44].start_wipe = 1;
    arm(44, engine[44].epoch);
    // Slots whose epoch count wraps to 0 after bit sync
    add_slot(12, 0, 900, 4, 16, 1, 0, 0);
    arm(12, WRAP - 2100 - 12);
    add_slot(27, 1, 900, 13, 1, 1, 0, 0);
    arm(27, WRAP - 2300 - 27);
    // Re-armed while its last batch waits in the record queue
    add_slot(20, 0, 900, 10, 5, 1, 0, 0);
    setup[20].noise = 60;
    setup[45].restart_ms = 1500;
    setup[45].noise = 400;
    setup[22].status_ms = 4000;
    // Commits across the epoch wrap, and re-arms with a commit before its handshake and before
    // its response
    add_slot(WRAP_SLOT, 0, 900, 9, WRAP_EDGE, 1, 0, 0);
    setup[WRAP_SLOT].bit_edge = WRAP_EDGE;
    setup[WRAP_SLOT].noise = 60;
    arm(WRAP_SLOT, WRAP - 1500);
    add_slot(HOLD_READY_SLOT, 0, -900, 15, 8, 1, 0, 0);
    add_slot(HOLD_RSP_SLOT, 0, 900, 2, 17, 1, 0, 0);
    // Further GPS slots, to fill the record queue
    foreach (FILL_ONLY[i]) begin
      add_slot(FILL_ONLY[i], 0, (i % 2) ? -900 : 900, (3 * i) % 20, (7 * i + 1) % 20, i % 2, 0, 0);
    end
    foreach (setup[s]) fill_slot[s] = setup[s].active && !setup[s].glo && s != 20 && s != 22;
    burst_ms = pick_burst();
    if (burst_ms < 0) fail("no tick for the burst");
    setup[20].restart_ms = burst_ms + 21;

    dump = '0;
    dump_take = 1'b0;
    reg_req = '0;
    commit_ready = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    @(posedge clk);

    rec_hold = 0;
    held_records = 0;
    rearm_records = 0;
    for (tick = 0; tick < RUN_MS; tick++) begin
      if (tick == burst_ms) begin
        rec_hold = 1;
        foreach (burst_due[s]) burst_due[s] = 1;
      end
      if (rec_hold) fill_queue();
      burst.delete();
      late.delete();
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (!setup[s].active || engine[s].stopped) continue;
        if (tick == setup[s].restart_ms && tick != 0) begin
          tb_dump_t stale;
          if (s == 20) rearm_records = model[s].expected.size();
          if (s == HOLD_READY_SLOT && commit.valid && int'(commit.slot) == s) rearm_in_flight++;
          if (s == HOLD_RSP_SLOT && rsp_pending && commit_slot == s) rearm_in_flight++;
          stale = last_dump[s];
          setup[s].generation++;
          setup[s].frame = (setup[s].frame + 6) % 20;
          arm(s, engine[s].epoch);
          // A dump of the old generation arrives after the new start and must be discarded.
          if (engine_step(s, d)) burst.push_back(d);
          stale.first   = 0;
          stale.epoch   = d.epoch + 1;
          stale.int_len = 1;
          stale.prompt  = -d.prompt;
          late.push_back(stale);
          continue;
        end
        if (tick == setup[s].status_ms && tick != 0) begin
          d = last_dump[s];
          d.status = 1;
          burst.push_back(d);
          engine[s].stopped = 1;
          continue;
        end
        if (tick == setup[s].host_ms && tick != 0) host_update(s);
        // Slot 33 later moves to 2 ms pieces that start one epoch after the bit edge, so
        // every bit crosses mid-bit or the edge and breaks the stream.
        if (s == 33 && tick == 3200) begin
          setup[s].host_len = 2;
          setup[s].host_offset = 1;
          host_update(s);
        end
        if (engine_step(s, d)) begin
          // Slots 22 and 3 lose a dump now and then, but never the first, and slot 8 sees
          // integrations with skipped samples.
          if (s == 22 && !d.first && !rec_hold && $urandom_range(0, 49) == 0) continue;
          if (s == 3 && !d.first && tick < 1000 && $urandom_range(0, 19) == 0) continue;
          if (s == 8 && !rec_hold && $urandom_range(0, 59) == 0) d.invalid = 1;
          if (burst_due[s]) d.invalid = 1;
          burst_due[s] = 0;
          burst.push_back(d);
        end
      end
      if (tick % 97 == 5) begin
        d = burst.size() > 0 ? burst[0] : d;
        d.status = 0;
        d.first = 0;
        d.generation = 15;  // no slot runs generation 15, so the dump is discarded
        burst.push_back(d);
      end
      burst.shuffle();
      foreach (late[i]) burst.push_back(late[i]);
      send(burst);
      repeat (TICK_CYCLES) @(posedge clk);
      if (tick inside {100, 600, 1200, 1505, 2500, 3500} || tick == burst_ms + 22) begin
        foreach (setup[s]) begin
          if (setup[s].active) check_registers(s);
        end
      end
      // Commit state after a re-arm with the commit in flight, once the response has come
      foreach (held_once[s]) begin
        if (held_once[s] && tick == setup[s].restart_ms + 8) check_registers(s);
      end
      if (sync_seen != sync_expected) begin
        fail($sformatf("tick %0d: %0d SYNC pulses, expected %0d", tick, sync_seen, sync_expected));
        sync_seen = sync_expected;
      end
    end
    repeat (50) @(posedge clk);

    // FINAL CHECKS
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (!setup[s].active) continue;
      check_registers(s);
      if (model[s].expected.size() != 0)
        fail($sformatf("slot %0d: %0d records missing", s, model[s].expected.size()));
    end
    check_registers(0);
    read_word(3, 1, 1, data, error);
    if (!error) fail("a write was not refused");
    read_word(50, 0, 0, data, error);
    if (!error) fail("slot 50 was not refused");
    read_word(3, 6, 0, data, error);
    if (!error) fail("word 6 was not refused");

    // Truth of the searches and time marks
    foreach (setup[s]) begin
      if (!setup[s].active) continue;
      if (model[s].stage != 3 && s != 22)
        fail($sformatf("slot %0d: no bit sync, best %0d, second %0d", s, model[s].best,
                       model[s].second));
    end
    foreach (setup[s]) begin
      if (!setup[s].active || s == 22) continue;
      if (model[s].edge_pos != sent_edge(s)) begin
        fail($sformatf(
             "slot %0d: edge found at %0d, sent at %0d", s, model[s].edge_pos, sent_edge(s)));
      end
      if (setup[s].glo && model[s].meander != sent_edge(s) % 10) begin
        fail($sformatf("slot %0d: meander edge not at the sent position", s));
      end
    end
    if (model[17].mark_count != 2 || model[17].mark_inverted || model[17].mark_errors != 3)
      fail("slot 17: time marks");
    if (model[30].mark_count != 2 || !model[30].mark_inverted || model[30].mark_errors != 3)
      fail("slot 30: time marks");
    if (model[35].mark_count != 0)
      fail("slot 35: an inverted time mark with one error too many was found");
    if (model[33].mark_count != 2 || model[34].mark_count != 2) fail("slots 33 and 34: time marks");
    if (model[41].mark_count != 0) fail("slot 41: a time mark with one error too many was found");
    if (mod20(
            model[17].mark_epoch - setup[17].bit_edge
        ) != 0 || mod_string(
            (model[17].mark_epoch - setup[17].bit_edge) / 20
        ) != 0) begin
      fail("slot 17: time mark not at a string end");
    end
    if (commits[3] != 1 || commits[17] != 1 || commits[30] != 1 || commits[41] != 1 ||
        commits[38] != 1 || commits[44] != 1 || commits[12] != 1 || commits[27] != 1)
      fail("one commit per synchronized slot expected");
    if (model[38].mark_count < 1 || model[38].mark_inverted || model[38].mark_errors != 0)
      fail("slot 38: time marks after a start with the wipe on");
    if (model[44].mark_count < 1 || !model[44].mark_inverted || model[44].mark_errors != 0)
      fail("slot 44: time marks after a start with the wipe on");
    if (model[27].mark_count < 1 || model[27].mark_inverted || model[27].mark_errors != 0)
      fail("slot 27: time marks across the epoch wrap");
    foreach (setup[s]) begin
      if (s != 12 && s != 27) continue;
      if (model[s].sync_epoch >= WRAP || last_start[s] < WRAP + 100)
        fail($sformatf("slot %0d: no symbols on both sides of the epoch wrap", s));
    end
    if (commits[8] != 1 || model[8].commit != 4)
      fail("slot 8: refused commit retried or not refused");
    if (commits[22] != 0 || commits[33] != 0 || commits[34] != 0)
      fail("commit without the mode channel");
    if (commits[20] != 2 || model[20].syncs != 2)
      fail("slot 20: one commit per generation expected");
    if (rearm_records == 0) fail("slot 20: no record waited in the queue when it was re-armed");
    if (commits[45] != model[45].syncs || model[45].syncs != 2) begin
      fail($sformatf(
           "slot 45: %0d commits for %0d syncs, one sync per generation expected",
           commits[45],
           model[45].syncs
           ));
    end
    if (commits[5] != 1 || commits[6] != 1) fail("twin slots: one commit each expected");
    if (model[5].sync_epoch != model[6].sync_epoch) fail("twin slots did not synchronize together");
    if (long_leads == 0) fail("no commit was issued one epoch or less before a bit edge");
    if (wrap_commits == 0 || commits[WRAP_SLOT] != 1)
      fail($sformatf("slot %0d: no commit across the epoch wrap", WRAP_SLOT));
    if (rearm_in_flight != 2 || commits[HOLD_READY_SLOT] != 2 || commits[HOLD_RSP_SLOT] != 2 ||
        model[HOLD_READY_SLOT].commit != 3 || model[HOLD_RSP_SLOT].commit != 3)
      fail($sformatf("re-arms with a commit in flight: %0d of 2 seen", rearm_in_flight));
    if (full_tick < 0) fail("the record queue was never full");
    if (symbol_checks < 1000) fail($sformatf("only %0d symbols checked", symbol_checks));

    $display("records %0d, symbols checked %0d, SYNC pulses %0d, sync epochs: 3 at %0d, 17 at %0d",
             records_seen, symbol_checks, sync_seen, model[3].sync_epoch, model[17].sync_epoch);
    $display(
        "records held at once %0d, of slot 20 at its re-arm %0d, sync epochs: 38 at %0d, 44 at %0d, 12 at %0d, 27 at %0d, %0d at %0d",
        held_records, rearm_records, model[38].sync_epoch, model[44].sync_epoch,
        model[12].sync_epoch, model[27].sync_epoch, WRAP_SLOT, model[WRAP_SLOT].sync_epoch);
    $display("queue full at tick %0d, burst at %0d, commits across the wrap %0d", full_tick,
             burst_ms, wrap_commits);

    reset_in_traffic();
    if (errors == 0) $display("TEST PASSED: unit_bsync");
    else $display("TEST FAILED: unit_bsync with %0d errors", errors);
    $finish;
  end

endmodule
