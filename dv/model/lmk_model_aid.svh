typedef class lmk_model_track;

typedef enum int {
  AID_DROP_RANGE = 0,
  AID_DROP_IDLE  = 1,
  AID_DROP_SOFT  = 2,
  AID_DROP_GEN   = 3,
  AID_DROP_FRAME = 4
} lmk_aid_drop_e;

// One message as the port took it
typedef struct {
  bit [7:0]        slot;             // beat 0 bits 5:0, wider so that a test can name any slot
  bit [7:0]        generation;
  bit [47:0]       tag;
  bit [31:0]       freq;
  bit [31:0]       rate;
  longint unsigned cycle;            // cycle whose edge took the second beat
  longint unsigned latest;           // last cycle by which it has surely left the FIFO
} lmk_aid_msg_t;

typedef struct {
  longint    rf;
  longint    rr;
  bit [47:0] rt;
  bit [7:0]  rg;
  bit        rw;
} lmk_aid_record_t;

// One aid computation, for the tests
typedef struct {
  int unsigned     slot;
  bit [31:0]       epoch;
  longint unsigned read;             // cycle the dump's state is read, in the model's timing
  bit              fresh;
  longint          aid;
  longint          q;
  bit              af_before;
  bit              st_before;
  bit              stale_rise;
  longint          f_before;         // F as the dump read it, before the change
  longint          f_after;          // F after the change, before the filter
  longint          f_end;            // F after the filter
} lmk_aid_trace_t;

class lmk_model_aid;

  lmk_model_track  track;            // slot states; without it no message is taken
  lmk_aid_record_t record[NUM_SLOT];
  bit              enable[NUM_SLOT];
  bit [7:0]        generation[NUM_SLOT];
  bit [15:0]       max_age = 16'd100;

  // INTAKE TIMING
  // A message leaves the FIFO within head_cycles of reaching its head, plus the drain wait when it
  // passes. The exact cycle is the design's, so the model only knows a window.
  int unsigned     head_cycles = 8;
  int unsigned     drain_wait = 73;   // AID_DRAIN_WAIT of the loop section and a commit response wait
  int unsigned     read_margin = 8;   // uncertainty of the model's dump read cycle

  // COUNTERS
  lmk_aid_msg_t    fifo[$];
  longint unsigned last_leave;
  int unsigned     beats;            // beats of the message in progress
  bit [63:0]       first_beat;
  longint unsigned taken;            // accepted by the loops, not wrapped
  int unsigned     drops[5];         // not saturated, the registers saturate at 65535
  int unsigned     pulses;           // error pulses of code 9
  int unsigned     stale_rises;
  int unsigned     ambiguous;
  string           notes[$];
  lmk_aid_msg_t    applied[NUM_SLOT][$];  // messages written into each record, in order
  lmk_aid_msg_t    dropped[$];
  lmk_aid_drop_e   dropped_reason[$];
  lmk_aid_trace_t  trace[$];

  // SLOT VIEW
  bit [3:0]        seen_gen[NUM_SLOT];
  bit              seen_active[NUM_SLOT];

  function new();
    reset();
  endfunction

  // Reset of the block: FIFO, counters, generations and records. ENABLE clears with them.
  function void reset();
    fifo.delete();
    last_leave = 0;
    beats = 0;
    taken = 0;
    drops = '{0, 0, 0, 0, 0};
    pulses = 0;
    stale_rises = 0;
    foreach (record[s]) begin
      record[s] = '{default: 0};
      enable[s] = 0;
      generation[s] = 0;
      applied[s].delete();
      if (track != null) begin
        seen_gen[s] = track.slots[s].generation;
        seen_active[s] = active(s);
      end else begin
        seen_gen[s] = 0;
        seen_active[s] = 0;
      end
    end
    dropped.delete();
    dropped_reason.delete();
  endfunction

  function void attach(lmk_model_track model);
    track = model;
    foreach (seen_gen[s]) begin
      seen_gen[s] = track.slots[s].generation;
      seen_active[s] = active(s);
    end
  endfunction

  function bit active(int s);
    if (track == null) return 0;
    return track.slots[s].state == SLOT_ARMED || track.slots[s].state == SLOT_RUNNING;
  endfunction

  static function longint sat(longint value, int bits);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // AIDING GENERATION
  // Arms and clones onto a slot show as scheduler generations. A slot that was active and is
  // active again with a new generation has stopped in between, so every arm of an active slot
  // and every end of a run counts.
  function void sync();
    if (track == null) return;
    foreach (generation[s]) begin
      int unsigned arms = 4'(track.slots[s].generation - seen_gen[s]);
      bit now_active = active(s);
      int unsigned stops = arms + int'(seen_active[s]) - int'(now_active);
      generation[s] += 8'(arms + stops);
      seen_gen[s] = track.slots[s].generation;
      seen_active[s] = now_active;
    end
  endfunction

  // PORT
  // Every beat taken, in order. A message of two beats enters the FIFO; any other length is a
  // framing error on its last beat.
  function void beat(bit [63:0] data, bit last, longint unsigned cycle);
    lmk_aid_msg_t msg;
    beats++;
    if (beats == 1) first_beat = data;
    if (!last) return;
    if (beats != 2) begin
      drops[AID_DROP_FRAME]++;
      pulses++;
      beats = 0;
      return;
    end
    beats = 0;
    msg.slot = {2'b00, first_beat[5:0]};
    msg.generation = first_beat[15:8];
    msg.tag = first_beat[63:16];
    msg.freq = data[31:0];
    msg.rate = data[63:32];
    msg.cycle = cycle;
    last_leave = ((last_leave > cycle) ? last_leave : cycle) + head_cycles + drain_wait;
    msg.latest = last_leave;
    fifo.push_back(msg);
  endfunction

  // Head checks in order, and the record write of a message that passes
  function void leave(lmk_aid_msg_t msg);
    lmk_aid_drop_e reason;
    bit drop = 1;
    int s = msg.slot;
    if (msg.slot >= NUM_SLOT) reason = AID_DROP_RANGE;
    else if (!active(s)) reason = AID_DROP_IDLE;
    else if (!track.slots[s].rate_hw) reason = AID_DROP_SOFT;
    else if (msg.generation != generation[s]) reason = AID_DROP_GEN;
    else drop = 0;
    if (drop) begin
      drops[reason]++;
      pulses++;
      dropped.push_back(msg);
      dropped_reason.push_back(reason);
      return;
    end
    record[s].rf = longint'($signed(msg.freq));
    record[s].rr = longint'($signed(msg.rate));
    record[s].rt = msg.tag;
    record[s].rg = msg.generation;
    record[s].rw = 1;
    applied[s].push_back(msg);
    taken++;
  endfunction

  // Every message that has surely left the FIFO by the given cycle
  function void drain_until(longint unsigned cycle);
    sync();
    while (fifo.size() > 0 && fifo[0].latest < cycle) leave(fifo.pop_front());
  endfunction

  // Everything still queued, once the port has been quiet for the drain bound
  function void drain_all();
    sync();
    while (fifo.size() > 0) leave(fifo.pop_front());
  endfunction

  function bit valid(int s);
    return record[s].rw && record[s].rg == generation[s];
  endfunction

  // EXTRAPOLATION
  // The record as it stands when the dump reads the slot's state. A message of the slot that may
  // land on either side of that cycle leaves the outcome open, which the test must avoid.
  function void extrapolate(int s, bit [47:0] sample_time, int unsigned set_int_len, longint unsigned read,
                            output bit fresh, output longint aid, output longint q);
    bit [47:0] target;
    bit [47:0] difference;
    longint age;
    longint limit;
    drain_until(read > read_margin ? read - read_margin : 0);
    foreach (fifo[m]) begin
      if (enable[s] && fifo[m].slot == s && fifo[m].cycle + 1 < read + read_margin) begin
        ambiguous++;
        notes.push_back($sformatf("slot %0d message taken on cycle %0d may or may not be in the record read on cycle %0d",
                                  s, fifo[m].cycle, read));
        break;
      end
    end
    target = sample_time + 48'(40_000 * set_int_len);
    difference = target - record[s].rt;
    age = longint'($signed(difference));
    q = (sat(age, 32) * 26844) >>> 20;
    limit = longint'(max_age) <<< 10;
    fresh = enable[s] && valid(s) && q >= -limit && q <= limit;
    aid = fresh ? sat(record[s].rf + ((record[s].rr * q) >>> 18), 32) : 0;
  endfunction

  // CLONE
  // The copied record belongs to the target's new generation when the source's is valid
  function void clone(int source, int target);
    sync();
    if (valid(source)) begin
      record[target] = record[source];
      record[target].rg = generation[target];
    end else record[target].rw = 0;
    enable[target] = enable[source];
  endfunction

  // LOOP_AID without the loop-state fields
  function bit [31:0] word(int s, bit af, bit st);
    sync();
    return {16'h0, generation[s], 4'h0, st, af, valid(s), enable[s]};
  endfunction

  function int unsigned counter(lmk_aid_drop_e reason);
    return (drops[reason] > 65535) ? 65535 : drops[reason];
  endfunction

  // SELF-CHECK
  // Worked cases of the extrapolation, the intake and the generation rules, with the expected
  // values computed by hand from the aiding section. Returns the failures and lists them.
  static function int unsigned self_check(lmk_model_track model);
    lmk_model_aid aid = new();
    int unsigned failures = 0;
    bit fresh;
    longint value;
    longint q;
    struct {
      bit [47:0] sample;
      bit [47:0] tag;
      longint    rf;
      longint    rr;
      int        max_age;
      bit        fresh;
      longint    q;
      longint    aid;
    } cases[6] = '{
      '{48'd1_000_000, 48'd600_000, 1000, 262144, 11, 1'b1, 11264, 12264},
      '{48'd1_000_000, 48'd600_000, 1000, 262144, 10, 1'b0, 11264, 0},
      '{48'd1_000_000, 48'd1_080_000, -7, 0, 2, 1'b1, -1025, -7},
      '{48'd1_000_000, 48'd1_080_000, -7, 0, 1, 1'b0, -1025, 0},
      '{48'hFFFF_FFFF_D8F0, 48'hFFFF_FFFF_B1E0, 5, -3, 100, 1'b1, 1280, 4},
      '{48'd0, 48'd0, 64'h7FFF_FFFF, 64'h4000_0000, 100, 1'b1, 1024, 64'h7FFF_FFFF}
    };
    aid.attach(model);
    foreach (cases[c]) begin
      aid.enable[3] = 1;
      aid.max_age = 16'(cases[c].max_age);
      aid.record[3] = '{rf: cases[c].rf, rr: cases[c].rr, rt: cases[c].tag, rg: aid.generation[3], rw: 1'b1};
      aid.extrapolate(3, cases[c].sample, 1, 0, fresh, value, q);
      if (fresh != cases[c].fresh || q != cases[c].q || value != cases[c].aid) begin
        failures++;
        $display("aid self-check case %0d: fresh %0d q %0d aid %0d, expected %0d %0d %0d", c, fresh, q, value,
                 cases[c].fresh, cases[c].q, cases[c].aid);
      end
    end

    // Invalid record, disabled slot
    aid.record[3].rg = aid.generation[3] + 8'd1;
    aid.extrapolate(3, 48'd0, 1, 0, fresh, value, q);
    if (fresh) begin
      failures++;
      $display("aid self-check: a record of another generation is fresh");
    end
    aid.record[3].rg = aid.generation[3];
    aid.enable[3] = 0;
    aid.extrapolate(3, 48'd0, 1, 0, fresh, value, q);
    if (fresh) begin
      failures++;
      $display("aid self-check: a disabled slot is fresh");
    end

    // Framing and head checks: slot 3 running on hardware loops, slot 4 on software, slot 5 idle
    model.slots[3].state = SLOT_RUNNING;
    model.slots[3].rate_hw = 1;
    model.slots[4].state = SLOT_ARMED;
    model.slots[4].rate_hw = 0;
    aid.sync();
    aid.beat({48'd9, aid.generation[3], 8'd3}, 1'b1, 10);
    aid.beat({48'd9, aid.generation[3], 8'd3}, 1'b0, 11);
    aid.beat(64'h1, 1'b0, 12);
    aid.beat(64'h1, 1'b1, 13);
    aid.beat({48'd9, aid.generation[3], 8'd3}, 1'b0, 14);
    aid.beat({32'd5, 32'd77}, 1'b1, 15);
    aid.beat({48'd9, 8'd0, 8'd50}, 1'b0, 16);
    aid.beat(64'h0, 1'b1, 17);
    aid.beat({48'd9, 8'd0, 8'd5}, 1'b0, 18);
    aid.beat(64'h0, 1'b1, 19);
    aid.beat({48'd9, aid.generation[4], 8'd4}, 1'b0, 20);
    aid.beat(64'h0, 1'b1, 21);
    aid.beat({48'd9, aid.generation[3] + 8'd1, 8'd3}, 1'b0, 22);
    aid.beat(64'h0, 1'b1, 23);
    aid.drain_all();
    if (aid.drops != '{1, 1, 1, 1, 2} || aid.taken != 1 || aid.pulses != 6 || aid.record[3].rf != 77 ||
        aid.record[3].rr != 5 || aid.record[3].rt != 9 || !aid.valid(3)) begin
      failures++;
      $display("aid self-check: drops %p taken %0d pulses %0d record %0d %0d %0d", aid.drops, aid.taken,
               aid.pulses, aid.record[3].rf, aid.record[3].rr, aid.record[3].rt);
    end

    // Generations: an arm, a stop, a stop and arm between two looks, a clone onto a slot
    begin
      bit [7:0] start = aid.generation[5];
      model.slots[5].generation++;
      model.slots[5].state = SLOT_ARMED;
      aid.sync();
      model.slots[5].state = SLOT_IDLE;
      aid.sync();
      model.slots[5].generation++;
      model.slots[5].state = SLOT_RUNNING;
      model.slots[5].state = SLOT_IDLE;
      model.slots[5].generation++;
      model.slots[5].state = SLOT_ARMED;
      aid.sync();
      if (aid.generation[5] != start + 8'd5 || aid.valid(5)) begin
        failures++;
        $display("aid self-check: generation %0d after three arms and two stops from %0d", aid.generation[5],
                 start);
      end
    end
    aid.record[3].rg = aid.generation[3];
    aid.enable[3] = 1;
    aid.clone(3, 5);
    if (!aid.valid(5) || aid.record[5].rf != 77 || !aid.enable[5]) begin
      failures++;
      $display("aid self-check: clone gives record %0d valid %0d enable %0d", aid.record[5].rf, aid.valid(5),
               aid.enable[5]);
    end
    aid.record[3].rw = 0;
    aid.clone(3, 5);
    if (aid.valid(5)) begin
      failures++;
      $display("aid self-check: clone of an invalid record leaves the target valid");
    end
    foreach (model.slots[s]) begin
      model.slots[s].state = SLOT_IDLE;
      model.slots[s].generation = 0;
      model.slots[s].rate_hw = 0;
    end
    return failures;
  endfunction

endclass
