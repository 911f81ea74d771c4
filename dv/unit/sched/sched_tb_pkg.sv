// Reference model, engine model and directed tests of the slot scheduler.
package sched_tb_pkg;
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;

  localparam int ROUND = 256;
  localparam int STORE_MIN = 84;  // load to store, cycles
  localparam int STORE_MAX = 127;
  localparam int LOAD_READ_FIRST = 2;  // first load read cycle of a phase

  typedef enum int {
    ENGINE_NORMAL,
    ENGINE_SILENT,
    ENGINE_MISS_START,
    ENGINE_RESYNC,
    ENGINE_LATE
  } engine_mode_e;

  typedef struct {
    int         due;
    ctx_store_t store;
    bit         repeated;  // for a bus block the slot has already processed
  } pending_store_t;

  // Source words of the engine model's next write-back of a slot
  typedef struct {
    bit                 pending;
    ctx_carr_t          carr;
    ctx_rates_t         rates;
    ctx_code_t          code;
    bit [CHIP_W-1:0]    chip;
    bit [MS_W-1:0]      ms_in_bit;
    bit                 behind;
    bit [SPACING_W-1:0] spacing;
    bit                 wipe;
    bit                 repeated;   // a bus block already processed, other fields unused
  } store_override_t;

  typedef enum int {
    CLONE_IDLE,
    CLONE_CHECK,
    CLONE_WAIT,
    CLONE_CAPTURED,
    CLONE_ENDING
  } clone_phase_e;

  class hw_op;
    bit                mode_channel;
    int                slot;
    bit          [3:0] generation;
    ctx_rate_a_t       rate_a;
    ctx_rate_b_t       rate_b;
    ctx_mode_t         mode;
    bit                expect_refused;
    bit                landed;  // a load showed one of its words before the response
    bit                done;
    commit_rsp_t       rsp;
    int                rsp_cycle;
  endclass

  class host_op;
    slot_req_t req;
    bit        done;
    slot_rsp_t rsp;
    int        rsp_cycle;  // round cycle of the response
    int        rsp_round;
    bit        expect_error;
    bit        landed;  // a load showed one of its words before the response
  endclass

  // SECDED REFERENCE
  // Columns in ascending order of the bytes of weight 3, then of weight 5.
  class secded;
    static bit [7:0] column[64];
    static bit       ready;

    static function void build();
      int n = 0;
      for (int weight = 3; weight <= 5; weight += 2) begin
        for (int value = 0; value < 256; value++) begin
          if ($countones(8'(value)) == weight && n < 64) begin
            column[n] = 8'(value);
            n++;
          end
        end
      end
      ready = 1;
    endfunction

    static function bit [71:0] encode(bit [63:0] data);
      bit [7:0] check = '0;
      if (!ready) build();
      for (int i = 0; i < 64; i++) begin
        if (data[i]) check ^= column[i];
      end
      return {check, data};
    endfunction
  endclass

  class sched_env;
    virtual sched_if vif;

    // TIME MODEL
    int now;  // cycles since reset release
    bit active;
    int rcycle;
    bit waiting;  // a completed GLONASS block waits for its round
    int glo_blocks;  // GLONASS blocks completed so far, numbered from 1
    int ring_block;  // block the rings took on the last first cycle of a round
    bit started;
    int round_no;
    int glo_period;
    int next_glo;
    int extra_round;  // round in which extra_glo adds pulses
    int extra_glo[$];  // round cycles of the extra pulses
    bit dut_rest_last;
    int dut_rests;  // cycles the unit's time rests between rounds
    bit overrun_expect;
    bit load_decision[NUM_ENGINE];

    // SLOT MODEL
    slot_state_e state[NUM_SLOT];
    bit [3:0] generation[NUM_SLOT];
    bit dis[NUM_SLOT];
    bit report[NUM_SLOT];
    bit req_rate[NUM_SLOT], req_mode[NUM_SLOT];
    bit mir_rate[NUM_SLOT], mir_mode[NUM_SLOT];
    bit copy_rate[NUM_SLOT], copy_mode[NUM_SLOT];
    bit hw_rate[NUM_SLOT], hw_mode[NUM_SLOT];
    bit [5:0] flags[NUM_SLOT];
    bit held[NUM_SLOT];
    int last_store[NUM_SLOT];
    bit [63:0] mem[NUM_SLOT][CTX_WORDS];
    bit [71:0] flip[NUM_SLOT][CTX_WORDS];  // injected errors still in the memory
    int corrected, uncorrected, late_count, overruns;
    int loads_seen[NUM_SLOT];
    int fault_reports[NUM_SLOT];
    int double_pulses, late_pulses, stop_pulses, overrun_pulses;
    int stop_expect;

    // ENGINE MODEL
    engine_mode_e mode[NUM_SLOT];
    bit inject_held_double;
    int held_plant[$];
    pending_store_t stores[NUM_ENGINE][$];

    // HOST
    host_op host_q[$];
    host_op host_cur;
    bit host_accepted;
    slot_clear_t clear_next;

    // HARDWARE COMMITS
    hw_op rate_q[$];
    hw_op mode_q[$];
    hw_op rate_cur;
    hw_op mode_cur;
    bit rate_accepted;
    bit mode_accepted;
    int hw_refused_pulses;
    int hw_refused_expect;

    // CLONE
    store_override_t overrides[NUM_SLOT][$];
    clone_req_t clone_next;
    bit clone_next_valid;
    clone_req_t clone_cur;
    clone_phase_e clone_phase;
    int clone_t;
    int clone_end_due;
    clone_status_t clone_outcome;  // outcome due on clone_end_due
    clone_status_t clone_flags;  // sticky outcome of the last clone
    bit [63:0] clone_words[CTX_WORDS];
    int clone_capture_cycle;
    int clone_capture_next_block;
    int clone_postponed;
    int clone_repeat_captures;  // captures from the store of a block already processed
    int clone_latency_max;
    int clone_event_cycle[NUM_SLOT];

    int errors;
    int checks;
    int landed_words;  // commit words shown by a load before the commit's response

    function new(virtual sched_if vif, int seed);
      this.vif = vif;
      void'($urandom(seed));
      secded::build();
      for (int s = 0; s < NUM_SLOT; s++) begin
        state[s] = SLOT_IDLE;
        mode[s]  = ENGINE_NORMAL;
      end
    endfunction

    function void fail(string what);
      errors++;
      $error("cycle %0d (round %0d cycle %0d): %s", now, round_no, rcycle, what);
    endfunction

    function void expect_eq(string what, longint got, longint want);
      checks++;
      if (got != want) fail($sformatf("%s: got %0h, want %0h", what, got, want));
    endfunction

    static function int engine_of(int slot);
      return slot % NUM_ENGINE;
    endfunction

    static function int addr_of(int slot, int word);
      return (slot / NUM_ENGINE) * CTX_WORDS + word;
    endfunction

    function bit engaged(int slot);
      return state[slot] == SLOT_ARMED || state[slot] == SLOT_RUNNING;
    endfunction

    function bit has_double(int slot, int word);
      return $countones(flip[slot][word]) == 2;
    endfunction

    function bit has_single(int slot, int word);
      return $countones(flip[slot][word]) == 1;
    endfunction

    // A double error found on a slot that is not faulted yet
    function void fault(int slot);
      if (state[slot] != SLOT_FAULTED) begin
        uncorrected++;
        report[slot]   = 1;
        flags[slot][1] = 1;
      end
      state[slot] = SLOT_FAULTED;
      dis[slot]   = 0;
    endfunction

    // Decode of one stored word at a read, load or scrub
    function void found(int slot, int word);
      if (has_single(slot, word)) begin
        corrected++;
        flip[slot][word] = '0;
      end else if (has_double(slot, word)) begin
        fault(slot);
      end
    endfunction

    // PER-CYCLE STEP
    // Runs at the falling edge: outputs of cycle now are checked, inputs of cycle now are driven.
    task automatic step();
      // The design holds a slot from the edge ending the load cycle, so a scrub read started on
      // the load cycle itself is legal. Plants wait one cycle.
      while (held_plant.size() > 0) begin
        int s = held_plant.pop_front();
        for (int w = 1; w <= 4; w++) inject(s, w, 2);
      end
      check_time();
      check_loads();
      check_host();
      check_hw();
      check_clone();
      if (active && rcycle == COPY_CYCLE - 1) begin
        for (int s = 0; s < NUM_SLOT; s++) begin
          copy_rate[s] = req_rate[s];
          copy_mode[s] = req_mode[s];
        end
      end
      if (active && rcycle % PHASE_CYCLES == 2) begin
        for (int e = 0; e < NUM_ENGINE; e++) begin
          int s = ((rcycle / PHASE_CYCLES + 1) % NUM_PHASE) * NUM_ENGINE + e;
          load_decision[e] = engaged(s) || report[s];
        end
      end
      check_status();
      drive_stores();
      drive_host();
      drive_hw();
      drive_clone();
      drive_clear();
      drive_glo();
      now++;
    endtask

    // TIME
    function void check_time();
      expect_eq("time.round_start", vif.time_o.round_start, active && rcycle == 0);
      expect_eq("time.phase", vif.time_o.phase, rcycle / PHASE_CYCLES);
      expect_eq("time.cycle", vif.time_o.cycle, rcycle % PHASE_CYCLES);
      expect_eq("time.running", vif.time_o.running, started);
      expect_eq("overrun_o", vif.overrun, overrun_expect);
      if (vif.overrun) overrun_pulses++;
      if (vif.time_o.phase == NUM_PHASE - 1 && vif.time_o.cycle == PHASE_CYCLES - 1
          && !vif.time_o.round_start) begin
        if (dut_rest_last) dut_rests++;
        dut_rest_last = 1;
      end else begin
        dut_rest_last = 0;
      end
      if (vif.double_error) double_pulses++;
      if (vif.late) late_pulses++;
      if (vif.slot_stop) stop_pulses++;
    endfunction

    // A block completing inside a running round waits for its end. The rings take the newest
    // block on the first cycle of a round, one completing in that cycle included, and a block
    // that no round took before the next completion is an overrun.
    function void drive_glo();
      bit periodic = (now == next_glo);
      bit extra = active && round_no == extra_round && (rcycle inside {extra_glo});
      bit glo = periodic || extra;
      bit waits = glo && active && rcycle != ROUND - 1;
      if (periodic) next_glo = now + glo_period;
      vif.glo_done <= glo;
      overrun_expect = glo && glo_blocks > 0 && ring_block != glo_blocks;
      if (overrun_expect) begin
        overruns++;
      end
      if (glo) glo_blocks++;
      if (active && rcycle == 0) ring_block = glo_blocks;
      if (active && rcycle == ROUND - 1 && (glo || waiting) || glo && !active) begin
        rcycle  = 0;
        active  = 1;
        waiting = 0;
        started = 1;
        round_no++;
      end else if (active && rcycle == ROUND - 1) begin
        active = 0;
      end else if (active) begin
        rcycle++;
      end
      if (waits) waiting = 1;
      if (glo) vif.glo_newest <= vif.glo_newest + 1'b1;
    endfunction

    // LOADS
    function void check_loads();
      bit at_load = active && (rcycle % PHASE_CYCLES == LOAD_CYCLE);
      for (int e = 0; e < NUM_ENGINE; e++) begin
        ctx_load_t l = vif.load[e];
        int s;
        bit dbl;
        if (!at_load) begin
          if (l.valid) fail($sformatf("engine %0d load outside its cycle", e));
          continue;
        end
        s = ((rcycle / PHASE_CYCLES + 1) % NUM_PHASE) * NUM_ENGINE + e;
        expect_eq($sformatf("load[%0d].valid", e), l.valid, load_decision[e]);
        if (!l.valid || !load_decision[e]) continue;
        loads_seen[s]++;
        for (int w = 0; w < CTX_WORDS; w++) commit_landed(s, w, l.ctx[w*64+:64]);
        dbl = 0;
        for (int w = 0; w < CTX_WORDS; w++) begin
          if (has_double(s, w)) dbl = 1;
          found(s, w);
        end
        expect_eq($sformatf("load[%0d].slot", e), l.slot, s);
        expect_eq($sformatf("load slot %0d state", s), l.state, state[s]);
        expect_eq($sformatf("load slot %0d disable", s), l.disable_req, dis[s]);
        expect_eq($sformatf("load slot %0d fault_report", s), l.fault_report, report[s]);
        expect_eq($sformatf("load slot %0d rate_req", s), l.rate_req, copy_rate[s]);
        expect_eq($sformatf("load slot %0d mode_req", s), l.mode_req, copy_mode[s]);
        expect_eq($sformatf("load slot %0d generation", s), l.generation, generation[s]);
        for (int w = 0; w < CTX_WORDS; w++) begin
          if (has_double(s, w) || (dbl && w == 0)) continue;
          expect_eq($sformatf("load slot %0d word %0d", s, w), l.ctx[w*64+:64], mem[s][w]);
        end
        if (report[s]) fault_reports[s]++;
        report[s] = 0;
        held[s]   = 1;
        engine_answer(e, l);
        if (inject_held_double && state[s] == SLOT_RUNNING && mode[s] == ENGINE_NORMAL) begin
          held_plant.push_back(s);
        end
      end
    endfunction

    // COMMITS IN FLIGHT
    // A taken commit writes its words before its response, and the two words of a rate commit
    // can fall on either side of a load read. A load that shows the new value of such a word
    // takes it as written, and the commit must then end accepted.
    function void commit_landed(int s, int w, bit [63:0] got);
      bit [63:0] value;
      bit hit = 0;
      if (host_cur != null && host_accepted && host_cur.req.slot == s) begin
        if (host_cur.req.op == SLOT_OP_COMMIT_RATE && w == CTX_RATE_A) begin
          hit   = 1;
          value = 64'(host_cur.req.rate_a);
        end else if (host_cur.req.op == SLOT_OP_COMMIT_RATE && w == CTX_RATE_B) begin
          hit   = 1;
          value = 64'(host_cur.req.rate_b);
        end else if (host_cur.req.op == SLOT_OP_COMMIT_MODE && w == CTX_MODE) begin
          hit   = 1;
          value = 64'(host_cur.req.mode);
        end
        if (hit && got == value && got != mem[s][w]) host_cur.landed = 1;
        else hit = 0;
      end
      if (!hit && rate_cur != null && rate_accepted && rate_cur.slot == s) begin
        if (w == CTX_RATE_A) begin
          hit   = 1;
          value = 64'(rate_cur.rate_a);
        end else if (w == CTX_RATE_B) begin
          hit   = 1;
          value = 64'(rate_cur.rate_b);
        end
        if (hit && got == value && got != mem[s][w]) rate_cur.landed = 1;
        else hit = 0;
      end
      if (!hit && mode_cur != null && mode_accepted && mode_cur.slot == s && w == CTX_MODE) begin
        value = 64'(mode_cur.mode);
        if (got == value && got != mem[s][w]) begin
          hit = 1;
          mode_cur.landed = 1;
        end
      end
      if (hit) begin
        landed_words++;
        mem[s][w]  = value;
        flip[s][w] = '0;
      end
    endfunction

    // ENGINE MODEL
    function void engine_answer(int e, ctx_load_t l);
      pending_store_t p;
      ctx_ctrl_t ctrl;
      int s = l.slot;
      if (mode[s] == ENGINE_SILENT) return;
      p.due = now + $urandom_range(STORE_MAX, STORE_MIN);
      p.store = '0;
      p.repeated = 0;
      p.store.valid = 1;
      p.store.slot = l.slot;
      ctrl = ctx_ctrl_t'(l.ctx[4*64+:64]);
      if (l.state == SLOT_FAULTED) begin
        p.store.write = 0;
      end else if (l.disable_req) begin
        p.store.events.stopped = 1;
      end else if (l.state == SLOT_ARMED && mode[s] == ENGINE_MISS_START) begin
        p.store.events.start_missed = 1;
      end else if (l.state == SLOT_RUNNING && mode[s] == ENGINE_RESYNC) begin
        p.store.events.resync_lost = 1;
      end else if (l.state == SLOT_RUNNING && overrides[s].size() > 0 && overrides[s][0].repeated)
          begin
        // a bus block already processed, so the words go back as loaded
        overrides[s].delete(0);
        p.store.write = 1;
        p.store.state = ctx_state_t'(l.ctx[64+:4*64]);
        p.repeated = 1;
      end else begin
        p.store.write = 1;
        if (l.state == SLOT_ARMED) begin
          p.store.events.started = 1;
          ctrl.rate_applied = 0;
          ctrl.mode_applied = 0;
        end
        if (l.rate_req != ctrl.rate_applied) begin
          if (mode[s] == ENGINE_LATE) p.store.events.rate_late = 1;
          else p.store.events.rate_applied = 1;
          ctrl.rate_applied = l.rate_req;
        end
        if (l.mode_req != ctrl.mode_applied) begin
          if (mode[s] == ENGINE_LATE) p.store.events.mode_late = 1;
          else p.store.events.mode_applied = 1;
          ctrl.mode_applied = l.mode_req;
        end
        ctrl.next_block = ctrl.next_block + 1'b1;
        p.store.state.carr = ctx_carr_t'({$urandom, $urandom});
        p.store.state.rates = ctx_rates_t'(l.ctx[2*64+:64]);
        p.store.state.code = ctx_code_t'({$urandom, $urandom});
        if (l.state == SLOT_RUNNING && overrides[s].size() > 0) begin
          store_override_t o = overrides[s].pop_front();
          p.store.pending = o.pending;
          p.store.state.carr = o.carr;
          p.store.state.rates = o.rates;
          p.store.state.code = o.code;
          ctrl.chip = o.chip;
          ctrl.ms_in_bit = o.ms_in_bit;
          ctrl.behind = o.behind;
          ctrl.spacing = o.spacing;
          ctrl.wipe = o.wipe;
        end
        p.store.state.ctrl = ctrl;
      end
      stores[e].push_back(p);
    endfunction

    function void drive_stores();
      for (int e = 0; e < NUM_ENGINE; e++) begin
        ctx_store_t st = '0;
        if (stores[e].size() > 0 && stores[e][0].due == now) begin
          pending_store_t p = stores[e].pop_front();
          st = p.store;
          apply_store(st, p.repeated);
        end
        vif.store[e] <= st;
      end
    endfunction

    function void apply_store(ctx_store_t st, bit repeated);
      int s = st.slot;
      clone_capture(st, repeated);
      held[s] = 0;
      last_store[s] = now;
      if (st.write && state[s] != SLOT_FAULTED) begin
        for (int w = 1; w <= 4; w++) begin
          mem[s][w]  = st.state[(w-1)*64+:64];
          flip[s][w] = '0;
        end
      end
      if (!engaged(s)) return;
      if (st.events.rate_applied || st.events.rate_late) mir_rate[s] = req_rate[s];
      if (st.events.mode_applied || st.events.mode_late) mir_mode[s] = req_mode[s];
      if (st.events.rate_late) begin
        late_count++;
        flags[s][4] = 1;
      end
      if (st.events.mode_late) begin
        late_count++;
        flags[s][3] = 1;
      end
      if (st.events.started) state[s] = SLOT_RUNNING;
      if (st.events.stopped || st.events.start_missed) begin
        state[s] = SLOT_IDLE;
        dis[s]   = 0;
      end
      if (st.events.start_missed) begin
        flags[s][5] = 1;
        stop_expect++;
      end
      if (st.events.resync_lost) begin
        state[s] = SLOT_FAULTED;
        flags[s][0] = 1;
        dis[s] = 0;
        stop_expect++;
      end
    endfunction

    // HOST PORT
    function void drive_host();
      slot_req_t r = '0;
      if (host_cur != null && !host_accepted && vif.host_taken) host_accepted = 1;
      if (host_cur == null && host_q.size() > 0) begin
        host_cur = host_q.pop_front();
        host_accepted = 0;
      end
      if (host_cur != null && !host_accepted) r = host_cur.req;
      vif.req <= r;
    endfunction

    function void check_host();
      if (!vif.rsp.valid) return;
      if (host_cur == null || !host_accepted) begin
        fail("response without a request");
        return;
      end
      host_cur.rsp = vif.rsp;
      host_cur.rsp_cycle = rcycle;
      host_cur.rsp_round = round_no;
      predict_host(host_cur);
      host_cur.done = 1;
      host_cur = null;
    endfunction

    function bit arm_valid(int s);
      ctx_param_t p = ctx_param_t'(mem[s][0]);
      ctx_ctrl_t c = ctx_ctrl_t'(mem[s][4]);
      bit [15:0] newest = (p.band == BAND_GPS) ? vif.gps_newest : vif.glo_newest;
      shortint lead = shortint'(p.start_block - newest);
      if (p.band == BAND_GPS && (p.prn < 1 || p.prn > 37)) return 0;
      if (c.int_len < 1 || c.int_len > 20) return 0;
      if (c.partial >= c.int_len) return 0;
      if (c.ms_in_bit > 19) return 0;
      if (c.chip >= ((p.band == BAND_GPS) ? 1023 : 511)) return 0;
      if (lead < 2) return 0;
      return 1;
    endfunction

    // A slot armed by the host or by a clone starts a new generation with no commit pending
    function void arm(int s);
      ctx_param_t p = ctx_param_t'(mem[s][0]);
      generation[s]++;
      req_rate[s] = 0;
      req_mode[s] = 0;
      mir_rate[s] = 0;
      mir_mode[s] = 0;
      copy_rate[s] = 0;
      copy_mode[s] = 0;
      hw_rate[s] = p.rate_hw;
      hw_mode[s] = p.mode_hw;
      state[s] = SLOT_ARMED;
      dis[s] = 0;
    endfunction

    function void predict_host(host_op op);
      slot_req_t r = op.req;
      int s = r.slot;
      bit err = 0;
      bit refuse = 0;
      bit [31:0] rdata = '0;
      if (s >= NUM_SLOT) begin
        err = 1;
      end else begin
        case (r.op)
          SLOT_OP_READ: begin
            err   = has_double(s, r.word);
            rdata = r.hi ? mem[s][r.word][63:32] : mem[s][r.word][31:0];
            found(s, r.word);
          end
          SLOT_OP_WRITE: begin
            if (r.word > 4 || engaged(s)) begin
              err = 1;
            end else begin
              found(s, r.word);
              flip[s][r.word] = '0;
              for (int b = 0; b < 4; b++) begin
                if (r.strb[b]) mem[s][r.word][(r.hi?32 : 0)+b*8+:8] = r.wdata[b*8+:8];
              end
            end
          end
          SLOT_OP_ARM: begin
            if (!(state[s] == SLOT_IDLE || (state[s] == SLOT_FAULTED && !report[s]))) begin
              refuse = 1;
            end else if (clone_busy() && clone_cur.target == s) begin
              refuse = 1;
            end else begin
              bit dbl = has_double(s, 0) || has_double(s, 4);
              found(s, 0);
              found(s, 4);
              for (int w = 5; w < CTX_WORDS; w++) begin
                mem[s][w]  = '0;
                flip[s][w] = '0;
              end
              if (dbl || !arm_valid(s)) begin
                refuse = 1;
              end else begin
                arm(s);
              end
            end
          end
          SLOT_OP_DISABLE: begin
            if (engaged(s)) dis[s] = 1;
          end
          SLOT_OP_COMMIT_RATE: begin
            if (!engaged(s) || req_rate[s] != mir_rate[s] || hw_rate[s]) begin
              refuse = 1;
            end else begin
              mem[s][5]   = 64'(r.rate_a);
              mem[s][6]   = 64'(r.rate_b);
              flip[s][5]  = '0;
              flip[s][6]  = '0;
              req_rate[s] = !req_rate[s];
            end
          end
          SLOT_OP_COMMIT_MODE: begin
            if (!engaged(s) || req_mode[s] != mir_mode[s] || hw_mode[s]) begin
              refuse = 1;
            end else begin
              mem[s][7]   = 64'(r.mode);
              flip[s][7]  = '0;
              req_mode[s] = !req_mode[s];
            end
          end
          default: err = 1;
        endcase
        if (refuse) flags[s][2] = 1;
      end
      if (op.landed && (err || refuse)) begin
        fail($sformatf("refused commit op %0d slot %0d wrote a word that a load showed", r.op, s));
      end
      expect_eq($sformatf("rsp.error op %0d slot %0d", r.op, s), op.rsp.error, err || refuse);
      if (op.expect_error != (err || refuse)) begin
        fail($sformatf(
             "test expected error=%0d for op %0d slot %0d (state %0d, rate %0d/%0d, mode %0d/%0d, hw %0d%0d)",
             op.expect_error,
             r.op,
             s,
             state[s],
             req_rate[s],
             mir_rate[s],
             req_mode[s],
             mir_mode[s],
             hw_rate[s],
             hw_mode[s]
             ));
      end
      if (r.op == SLOT_OP_READ && s < NUM_SLOT && !err) begin
        expect_eq($sformatf("rsp.rdata slot %0d word %0d hi %0d", s, r.word, r.hi), op.rsp.rdata,
                  rdata);
      end
    endfunction

    // HARDWARE COMMIT PORTS
    function void drive_hw();
      rate_commit_t rc = '0;
      mode_commit_t mc = '0;
      if (rate_cur != null && !rate_accepted && vif.rate_taken) rate_accepted = 1;
      if (mode_cur != null && !mode_accepted && vif.mode_taken) mode_accepted = 1;
      if (rate_cur == null && rate_q.size() > 0) begin
        rate_cur = rate_q.pop_front();
        rate_accepted = 0;
      end
      if (mode_cur == null && mode_q.size() > 0) begin
        mode_cur = mode_q.pop_front();
        mode_accepted = 0;
      end
      if (rate_cur != null && !rate_accepted) begin
        rc.valid = 1;
        rc.slot = 6'(rate_cur.slot);
        rc.generation = rate_cur.generation;
        rc.rate_a = rate_cur.rate_a;
        rc.rate_b = rate_cur.rate_b;
      end
      if (mode_cur != null && !mode_accepted) begin
        mc.valid = 1;
        mc.slot = 6'(mode_cur.slot);
        mc.generation = mode_cur.generation;
        mc.mode = mode_cur.mode;
      end
      vif.rate_commit <= rc;
      vif.mode_commit <= mc;
    endfunction

    function void check_hw();
      bit refused_rsp = (vif.rate_rsp.valid && vif.rate_rsp.refused)
          || (vif.mode_rsp.valid && vif.mode_rsp.refused);
      expect_eq("commit_refused_o", vif.commit_refused, refused_rsp);
      if (vif.commit_refused) hw_refused_pulses++;
      if (vif.rate_rsp.valid) rate_cur = answer_hw(rate_cur, rate_accepted, vif.rate_rsp, "rate");
      if (vif.mode_rsp.valid) mode_cur = answer_hw(mode_cur, mode_accepted, vif.mode_rsp, "mode");
    endfunction

    // Ends the commit in flight on one channel, which then has none
    function hw_op answer_hw(hw_op cur, bit accepted, commit_rsp_t rsp, string channel);
      if (cur == null || !accepted) begin
        fail({channel, " response without a commit"});
        return cur;
      end
      cur.rsp = rsp;
      cur.rsp_cycle = rcycle;
      predict_hw(cur);
      cur.done = 1;
      return null;
    endfunction

    function void predict_hw(hw_op op);
      int s = op.slot;
      bit refuse;
      if (s >= NUM_SLOT) begin
        refuse = 1;
      end else if (op.mode_channel) begin
        refuse = op.generation != generation[s] || !engaged(s) || req_mode[s] != mir_mode[s] ||
            !hw_mode[s];
      end else begin
        refuse = op.generation != generation[s] || !engaged(s) || req_rate[s] != mir_rate[s] ||
            !hw_rate[s];
      end
      if (refuse && op.landed) begin
        fail($sformatf(
             "refused %s commit slot %0d wrote a word that a load showed",
             op.mode_channel ? "mode" : "rate",
             s
             ));
      end
      if (refuse) begin
        hw_refused_expect++;
        if (s < NUM_SLOT) flags[s][2] = 1;
      end else if (op.mode_channel) begin
        mem[s][7]   = 64'(op.mode);
        flip[s][7]  = '0;
        req_mode[s] = !req_mode[s];
      end else begin
        mem[s][5]   = 64'(op.rate_a);
        mem[s][6]   = 64'(op.rate_b);
        flip[s][5]  = '0;
        flip[s][6]  = '0;
        req_rate[s] = !req_rate[s];
      end
      expect_eq($sformatf("%s commit slot %0d refused", op.mode_channel ? "mode" : "rate", s),
                op.rsp.refused, refuse);
      if (op.expect_refused != refuse) begin
        fail($sformatf(
             "test expected refused=%0d for %s commit slot %0d generation %0d",
             op.expect_refused,
             op.mode_channel ? "mode" : "rate",
             s,
             op.generation
             ));
      end
    endfunction

    // CLONE MODEL
    function bit clone_busy();
      return clone_phase != CLONE_IDLE && !(clone_phase == CLONE_ENDING && now >= clone_end_due);
    endfunction

    // The design finds a double error a few cycles before the model does, so the abort it
    // causes is taken on any cycle while one waits in the source.
    function bit undiscovered_double(int s);
      for (int w = 0; w < CTX_WORDS; w++) begin
        if (has_double(s, w)) return 1;
      end
      return 0;
    endfunction

    function bit at_rest(int s);
      return state[s] == SLOT_IDLE || (state[s] == SLOT_FAULTED && !report[s]);
    endfunction

    function void clone_finish(clone_status_t outcome, int delay = 1);
      clone_phase   = CLONE_ENDING;
      clone_end_due = now + delay;
      clone_outcome = outcome;
    endfunction

    function void drive_clone();
      clone_req_t c = clone_cur;
      c.start = 0;
      if (clone_next_valid) begin
        c = clone_next;
        c.start = 1;
        clone_next_valid = 0;
        if (!clone_busy()) begin
          clone_cur = c;
          clone_t = now;
          clone_phase = CLONE_CHECK;
        end
      end
      vif.clone <= c;
    endfunction

    // Outputs of this cycle first, then the decisions that take effect on its closing edge
    function void check_clone();
      int src = clone_cur.source;
      int tgt = clone_cur.target;
      bit reject;
      expect_eq("clone_event_o.valid", vif.clone_event.valid,
                vif.clone_end && vif.clone_status.done);
      if (vif.clone_end) begin
        if (clone_phase == CLONE_ENDING && now == clone_end_due) begin
          clone_flags = clone_outcome;
          clone_phase = CLONE_IDLE;
        end else if (clone_phase == CLONE_CAPTURED) begin
          clone_arm_target();
          clone_phase = CLONE_IDLE;
        end else if (clone_phase == CLONE_WAIT && undiscovered_double(src)) begin
          expect_eq("clone aborted by a fault", vif.clone_status, 4'b0010);
          clone_flags = '{aborted: 1, default: 0};
          clone_phase = CLONE_IDLE;
        end else begin
          fail($sformatf("clone end in model phase %0d", clone_phase));
        end
      end else if (clone_phase == CLONE_ENDING && now == clone_end_due) begin
        fail("clone end missing");
        clone_flags = clone_outcome;
        clone_phase = CLONE_IDLE;
      end
      if (!(clone_phase == CLONE_WAIT && undiscovered_double(src))) begin
        expect_eq("clone_status", vif.clone_status,
                  clone_busy() && now > clone_t ? 4'b1000 : 4'(clone_flags));
      end

      case (clone_phase)
        CLONE_CHECK: begin
          reject = src >= NUM_SLOT || tgt >= NUM_SLOT || src == tgt || clone_cur.int_len == 0
              || clone_cur.int_len > 20 || clone_cur.code_offset > 65536
              || clone_cur.code_offset < -65536;
          if (!reject) reject = !at_rest(tgt);
          if (reject) clone_finish('{rejected: 1, default: 0});
          else if (state[src] != SLOT_RUNNING) clone_finish('{aborted: 1, default: 0});
          else clone_phase = CLONE_WAIT;
        end
        CLONE_WAIT: begin
          if (state[src] != SLOT_RUNNING) clone_finish('{aborted: 1, default: 0}, 2);
        end
        default: ;
      endcase
    endfunction

    // Called for every store as the design accepts it. The store of a repeated block is a
    // write-back like any other.
    function void clone_capture(ctx_store_t st, bit repeated);
      ctx_param_t sp;
      longint code_length;
      longint x;
      if (clone_phase != CLONE_WAIT || st.slot != clone_cur.source || now < clone_t + 2) return;
      if (!st.write || st.events.stopped || st.events.start_missed || st.events.resync_lost) return;
      sp = ctx_param_t'(mem[st.slot][0]);
      code_length = (sp.band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
      x = (longint'(st.state.ctrl.chip) << 32) + longint'(st.state.code.frac)
          + 64 * longint'(st.state.rates.code_rate);
      if (st.pending || x >= (code_length << 32)) begin
        clone_postponed++;
        return;
      end
      if (repeated) clone_repeat_captures++;
      clone_phase = CLONE_CAPTURED;
      clone_capture_cycle = now;
      clone_compute(st, sp);
    endfunction

    // Target words after the tracking path rule, from the captured write-back
    function void clone_compute(ctx_store_t st, ctx_param_t sp);
      ctx_param_t p = sp;
      ctx_carr_t carr;
      ctx_rates_t rates;
      ctx_code_t code;
      ctx_ctrl_t ctrl = '0;
      longint code_length = (sp.band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
      longint x;
      int shift = 0;
      int ms;
      bit [63:0] phase;
      x = (longint'(st.state.ctrl.chip) << 32) + longint'(st.state.code.frac)
          + 64 * longint'(st.state.rates.code_rate) + longint'(clone_cur.code_offset) * 65536;
      if (x < 0) begin
        x += code_length << 32;
        shift = -1;
      end else if (x >= (code_length << 32)) begin
        x -= code_length << 32;
        shift = 1;
      end
      ms = (int'(st.state.ctrl.ms_in_bit) + shift - int'(st.state.ctrl.behind) + 40) % 20;
      phase = {st.state.carr.cycles, st.state.carr.frac};
      phase += 64'(64 * longint'($signed(st.state.rates.carr_rate)));
      phase += 64'(longint'(clone_cur.carr_offset));
      p.reserved = '0;
      p.antenna = clone_cur.antenna;
      p.profile = clone_cur.profile;
      p.start_block = st.state.ctrl.next_block + 16'd1;
      carr = ctx_carr_t'(phase);
      rates.code_rate = st.state.rates.code_rate;
      rates.carr_rate = st.state.rates.carr_rate + clone_cur.freq_offset;
      code.epoch = st.state.code.epoch + 32'(shift);
      code.frac = x[31:0];
      ctrl.next_block = st.state.ctrl.next_block + 16'd1;
      ctrl.chip = x[41:32];
      ctrl.ms_in_bit = 5'(ms);
      ctrl.first = 1;
      ctrl.int_len = clone_cur.int_len;
      ctrl.spacing = st.state.ctrl.spacing;
      ctrl.wipe = st.state.ctrl.wipe;
      ctrl.profile = clone_cur.profile;
      clone_words[0] = 64'(p);
      clone_words[1] = 64'(carr);
      clone_words[2] = 64'(rates);
      clone_words[3] = 64'(code);
      clone_words[4] = 64'(ctrl);
      for (int w = 5; w < CTX_WORDS; w++) clone_words[w] = '0;
      clone_capture_next_block = st.state.ctrl.next_block;
    endfunction

    // The design arms the target on the edge that raises clone_end_o
    function void clone_arm_target();
      int t = clone_cur.target;
      int latency = now - clone_capture_cycle;
      if (latency > clone_latency_max) clone_latency_max = latency;
      if (!at_rest(t)) begin
        expect_eq("clone of a target that left rest ends rejected", vif.clone_status, 4'b0001);
        clone_flags = '{rejected: 1, default: 0};
        return;
      end
      expect_eq("clone done", vif.clone_status, 4'b0100);
      clone_flags = '{done: 1, default: 0};
      for (int w = 0; w < CTX_WORDS; w++) begin
        mem[t][w]  = clone_words[w];
        flip[t][w] = '0;
      end
      arm(t);
      clone_event_cycle[t] = now;
      expect_eq("clone_event.source", vif.clone_event.source, clone_cur.source);
      expect_eq("clone_event.target", vif.clone_event.target, t);
      expect_eq("clone_event.generation", vif.clone_event.generation, generation[t]);
      expect_eq("clone_event.freq_offset", vif.clone_event.freq_offset, clone_cur.freq_offset);
      expect_eq("clone_end_o after capture", latency > 0, 1);
    endfunction

    function void drive_clear();
      vif.clear <= clear_next;
      if (clear_next.valid) begin
        flags[clear_next.slot] &= ~clear_next.clear;
      end
      clear_next = '0;
    endfunction

    // STATUS
    // Slots with an undiscovered double error are left out, because the design finds it
    // some cycles before the model does.
    function void check_status();
      for (int s = 0; s < NUM_SLOT; s++) begin
        slot_status_t st = vif.status[s];
        bit pending_double = 0;
        for (int w = 0; w < CTX_WORDS; w++) begin
          if (has_double(s, w)) pending_double = 1;
        end
        if (pending_double) continue;
        expect_eq($sformatf("status[%0d].state", s), st.state, state[s]);
        expect_eq($sformatf("status[%0d].generation", s), st.generation, generation[s]);
        expect_eq($sformatf("status[%0d].rate_pending", s), st.rate_pending,
                  req_rate[s] != mir_rate[s]);
        expect_eq($sformatf("status[%0d].mode_pending", s), st.mode_pending,
                  req_mode[s] != mir_mode[s]);
        expect_eq($sformatf("status[%0d].flags", s), {
                  st.start_missed, st.rate_late, st.mode_late, st.refused, st.fault, st.resync},
                  flags[s]);
        expect_eq($sformatf("running[%0d]", s), vif.running[s], state[s] == SLOT_RUNNING);
      end
    endfunction

    task automatic check_counters(string where);
      expect_eq({where, ": corrected"}, vif.sched_status.corrected, corrected);
      expect_eq({where, ": uncorrected"}, vif.sched_status.uncorrected, uncorrected);
      expect_eq({where, ": late"}, vif.sched_status.late, late_count);
      expect_eq({where, ": overruns"}, vif.sched_status.overruns, overruns);
      expect_eq({where, ": init_done"}, vif.sched_status.init_done, 1);
    endtask

    // MEMORY
    function void inject(int slot, int word, int bits);
      bit [71:0] mask = '0;
      while ($countones(mask) < bits) mask[$urandom_range(71, 0)] = 1;
      flip[slot][word] ^= mask;
      vif.inject_engine.push_back(engine_of(slot));
      vif.inject_addr.push_back(addr_of(slot, word));
      vif.inject_mask.push_back(mask);
      vif.inject_count++;
    endfunction

    // State words of a slot whose store may still be draining are left out.
    function void check_memory(string where);
      for (int s = 0; s < NUM_SLOT; s++) begin
        for (int w = 0; w < CTX_WORDS; w++) begin
          if (w >= 1 && w <= 4 && now - last_store[s] < 40) continue;
          expect_eq($sformatf("%s: memory slot %0d word %0d", where, s, w), vif.mem[engine_of(s
                    )][addr_of(s, w)], secded::encode(mem[s][w]) ^ flip[s][w]);
        end
      end
    endfunction

    // TEST HELPERS
    task automatic cycles(int n);
      repeat (n) @(negedge vif.clk_i);
    endtask

    task automatic host(slot_req_t r, bit expect_error = 0, output host_op op);
      op = new();
      r.valid = 1;
      op.req = r;
      op.expect_error = expect_error;
      host_q.push_back(op);
      while (!op.done) @(negedge vif.clk_i);
    endtask

    task automatic write_word(int slot, int word, bit [63:0] data, bit expect_error = 0);
      slot_req_t r = '0;
      host_op op;
      r.op = SLOT_OP_WRITE;
      r.slot = 6'(slot);
      r.word = 3'(word);
      r.strb = 4'hf;
      r.wdata = data[31:0];
      host(r, expect_error, op);
      r.hi = 1;
      r.wdata = data[63:32];
      host(r, expect_error, op);
    endtask

    task automatic read_word(int slot, int word, bit expect_error = 0);
      slot_req_t r = '0;
      host_op op;
      r.op   = SLOT_OP_READ;
      r.slot = 6'(slot);
      r.word = 3'(word);
      host(r, expect_error, op);
      r.hi = 1;
      host(r, expect_error, op);
    endtask

    task automatic simple_op(slot_op_e code, int slot, bit expect_error = 0);
      slot_req_t r = '0;
      host_op op;
      r.op = code;
      r.slot = 6'(slot);
      r.rate_a = ctx_rate_a_t'({$urandom, $urandom});
      r.rate_b = ctx_rate_b_t'({$urandom, $urandom});
      r.mode = ctx_mode_t'({$urandom, $urandom});
      host(r, expect_error, op);
    endtask

    function ctx_param_t good_param(int slot, band_e band, int lead);
      ctx_param_t p = '0;
      p.band = band;
      p.prn = (band == BAND_GPS) ? 6'(1 + slot % 37) : 6'(0);
      p.antenna = 2'(slot);
      p.start_block = ((band == BAND_GPS) ? vif.gps_newest : vif.glo_newest) + 16'(lead);
      return p;
    endfunction

    function ctx_ctrl_t good_ctrl();
      ctx_ctrl_t c = '0;
      c.int_len = 5'd5;
      c.partial = 5'd2;
      c.ms_in_bit = 5'd19;
      c.chip = 10'd510;
      return c;
    endfunction

    task automatic setup_slot(int slot, ctx_param_t p, ctx_ctrl_t c);
      write_word(slot, 0, 64'(p));
      write_word(slot, 1, {$urandom, $urandom});
      write_word(slot, 2, {$urandom, $urandom});
      write_word(slot, 3, {$urandom, $urandom});
      write_word(slot, 4, 64'(c));
    endtask

    task automatic arm_slot(int slot, band_e band = BAND_GLO);
      setup_slot(slot, good_param(slot, band, 4), good_ctrl());
      simple_op(SLOT_OP_ARM, slot);
    endtask

    task automatic wait_state(int slot, slot_state_e want, int limit = 4 * ROUND);
      int n = 0;
      while (state[slot] != want && n < limit) begin
        @(negedge vif.clk_i);
        n++;
      end
      if (state[slot] != want) fail($sformatf("slot %0d never reached state %0d", slot, want));
    endtask

    task automatic wait_round_cycle(int c);
      do @(negedge vif.clk_i); while (!(active && rcycle == c));
    endtask

    // TESTS
    task automatic test_init();
      int n = 0;
      while (!vif.init_done) begin
        if (vif.ready) fail("ready before init_done");
        @(negedge vif.clk_i);
        n++;
      end
      expect_eq("init cycles", n, BANK_WORDS);
      for (int s = 0; s < NUM_SLOT; s++) begin
        for (int w = 0; w < CTX_WORDS; w++) begin
          mem[s][w]  = '0;
          flip[s][w] = '0;
        end
      end
      check_memory("after init");
    endtask

    task automatic test_host_rw();
      slot_req_t r = '0;
      host_op op;
      for (int n = 0; n < 40; n++) begin
        int s = $urandom_range(NUM_SLOT - 1);
        r = '0;
        r.op = SLOT_OP_WRITE;
        r.slot = 6'(s);
        r.word = 3'($urandom_range(4));
        r.hi = 1'($urandom);
        r.strb = 4'($urandom);
        r.wdata = $urandom;
        host(r, 0, op);
      end
      for (int s = 0; s < NUM_SLOT; s += 5) begin
        for (int w = 0; w < CTX_WORDS; w++) read_word(s, w);
      end
      write_word(3, 5, 64'h1, 1);
      write_word(3, 7, 64'h1, 1);
      r = '0;
      r.op = SLOT_OP_READ;
      r.slot = 6'(NUM_SLOT);
      host(r, 1, op);
      check_memory("host writes");
    endtask

    task automatic test_arm_checks();
      int s = 13;
      ctx_param_t p;
      ctx_ctrl_t c;
      // each refusal alone
      p = good_param(s, BAND_GPS, 4);
      p.prn = 0;
      setup_slot(s, p, good_ctrl());
      simple_op(SLOT_OP_ARM, s, 1);
      p.prn = 38;
      write_word(s, 0, 64'(p));
      simple_op(SLOT_OP_ARM, s, 1);
      p.prn = 37;
      write_word(s, 0, 64'(p));
      c = good_ctrl();
      c.int_len = 0;
      write_word(s, 4, 64'(c));
      simple_op(SLOT_OP_ARM, s, 1);
      c.int_len = 21;
      c.partial = 0;
      write_word(s, 4, 64'(c));
      simple_op(SLOT_OP_ARM, s, 1);
      c = good_ctrl();
      c.partial = c.int_len;
      write_word(s, 4, 64'(c));
      simple_op(SLOT_OP_ARM, s, 1);
      c = good_ctrl();
      c.ms_in_bit = 20;
      write_word(s, 4, 64'(c));
      simple_op(SLOT_OP_ARM, s, 1);
      c = good_ctrl();
      c.chip = 1023;
      write_word(s, 4, 64'(c));
      simple_op(SLOT_OP_ARM, s, 1);
      p = good_param(s, BAND_GLO, 4);
      c.chip = 511;
      setup_slot(s, p, c);
      simple_op(SLOT_OP_ARM, s, 1);
      c.chip = 1022;
      p = good_param(s, BAND_GPS, 1);
      setup_slot(s, p, c);
      simple_op(SLOT_OP_ARM, s, 1);
      p = good_param(s, BAND_GPS, -3);
      write_word(s, 0, 64'(p));
      simple_op(SLOT_OP_ARM, s, 1);
      // accepted at the limits, then refused as not idle
      p = good_param(s, BAND_GPS, 2);
      write_word(s, 0, 64'(p));
      simple_op(SLOT_OP_ARM, s, 0);
      simple_op(SLOT_OP_ARM, s, 1);
      write_word(s, 1, 64'h5, 1);
      // GLONASS takes any PRN field
      p = good_param(14, BAND_GLO, 3);
      p.prn = 0;
      setup_slot(14, p, good_ctrl());
      simple_op(SLOT_OP_ARM, 14, 0);
      clear_next.valid = 1;
      clear_next.slot  = 6'(s);
      clear_next.clear = 6'b000100;
      cycles(2);
    endtask

    task automatic test_run_and_commit();
      ctx_param_t p;
      // armed slots start and run
      for (int s = 0; s < NUM_SLOT; s += 3) begin
        if (state[s] == SLOT_IDLE) arm_slot(s);
      end
      wait_state(0, SLOT_RUNNING);
      cycles(3 * ROUND);
      // commit refusals
      simple_op(SLOT_OP_COMMIT_RATE, 1, 1);  // idle
      simple_op(SLOT_OP_COMMIT_MODE, 1, 1);
      simple_op(SLOT_OP_COMMIT_RATE, 3, 0);
      simple_op(SLOT_OP_COMMIT_RATE, 3, 1);  // pending
      simple_op(SLOT_OP_COMMIT_MODE, 3, 0);  // other channel is free
      p = good_param(2, BAND_GLO, 4);
      p.rate_hw = 1;
      setup_slot(2, p, good_ctrl());
      simple_op(SLOT_OP_ARM, 2);
      simple_op(SLOT_OP_COMMIT_RATE, 2, 1);  // owned by the loops
      simple_op(SLOT_OP_COMMIT_MODE, 2, 0);
      wait_state(2, SLOT_RUNNING);
      cycles(3 * ROUND);
      expect_eq("slot 3 rate applied", req_rate[3] == mir_rate[3], 1);
      simple_op(SLOT_OP_COMMIT_RATE, 3, 0);  // free again after the apply
      cycles(3 * ROUND);
    endtask

    // Mode commits whose responses fall around the copy cycle. The next load of the slot shows
    // which of them the copy took.
    task automatic test_copy_cutoff();
      int hits[int];
      int slots[$] = '{15, 18, 21, 24, 27, 30, 33, 36, 39, 42, 45, 12};
      int attempt = 0;
      foreach (slots[i]) begin
        if (!engaged(slots[i])) arm_slot(slots[i]);
      end
      wait_state(12, SLOT_RUNNING);
      while (attempt < 12 || !hits.exists(
          COPY_CYCLE - 1
      ) || !hits.exists(
          COPY_CYCLE
      )) begin
        int s = slots[attempt%slots.size()];
        host_op op;
        slot_req_t r = '0;
        if (attempt >= 48) break;
        while (req_mode[s] != mir_mode[s] || state[s] != SLOT_RUNNING) @(negedge vif.clk_i);
        wait_round_cycle(179 + attempt % 9);
        r.op   = SLOT_OP_COMMIT_MODE;
        r.slot = 6'(s);
        r.mode = ctx_mode_t'({$urandom, $urandom});
        host(r, 0, op);
        hits[op.rsp_cycle]++;
        attempt++;
      end
      check_cutoff(hits, "copy cutoff", "");
      cycles(3 * ROUND);
    endtask

    // Commits answered on both sides of the copy cycle
    function void check_cutoff(int hits[int], string test, string kind);
      foreach (hits[c]) begin
        $display("%s: %0d%s commits answered on round cycle %0d", test, hits[c], kind, c);
      end
      if (!hits.exists(COPY_CYCLE - 1) || !hits.exists(COPY_CYCLE)) begin
        fail({test, " test missed cycle 189 or 190"});
      end
    endfunction

    task automatic test_single_error();
      int c0;
      int s = 6;
      if (!engaged(s)) begin
        arm_slot(s);
        wait_state(s, SLOT_RUNNING);
      end
      wait_round_cycle(40);
      inject(s, 0, 1);
      inject(s, 5, 1);
      inject(47, 7, 1);  // idle slot, found by a host read
      c0 = corrected;
      cycles(2 * ROUND);
      expect_eq("corrected after load", corrected, c0 + 2);
      read_word(47, 7);
      cycles(8);
      check_counters("single errors");
      check_memory("single errors");
    endtask

    task automatic test_double_error();
      int s = 11;
      int reports;
      arm_slot(s);
      wait_state(s, SLOT_RUNNING);
      wait_round_cycle(100);
      inject(s, 6, 2);
      reports = fault_reports[s];
      wait_state(s, SLOT_FAULTED);
      cycles(3 * ROUND);
      expect_eq("fault reports", fault_reports[s], reports + 1);
      expect_eq("double_error pulses", double_pulses > 0, 1);
      check_counters("double error");
      // arm again, which also clears the shadow words
      setup_slot(s, good_param(s, BAND_GLO, 4), good_ctrl());
      simple_op(SLOT_OP_ARM, s, 0);
      wait_state(s, SLOT_RUNNING);
      clear_next.valid = 1;
      clear_next.slot  = 6'(s);
      clear_next.clear = 6'b000010;
      cycles(2);
      // an idle slot read with a double error faults it
      inject(20, 2, 2);
      read_word(20, 2, 1);
      cycles(2 * ROUND);
      expect_eq("idle slot fault reports", fault_reports[20], 1);
      simple_op(SLOT_OP_ARM, 20, 1);  // parameters are still zero
      write_word(20, 2, 64'h0);
      setup_slot(20, good_param(20, BAND_GLO, 4), good_ctrl());
      simple_op(SLOT_OP_ARM, 20, 0);
      check_counters("double error on read");
    endtask

    task automatic test_lifecycle_events();
      int stops = stop_pulses;
      int lates = late_pulses;
      mode[7] = ENGINE_MISS_START;
      arm_slot(7);
      wait_state(7, SLOT_IDLE);
      mode[10] = ENGINE_RESYNC;
      if (!engaged(10)) arm_slot(10);
      wait_state(10, SLOT_FAULTED);
      mode[16] = ENGINE_LATE;
      if (!engaged(16)) arm_slot(16);
      wait_state(16, SLOT_RUNNING);
      simple_op(SLOT_OP_COMMIT_RATE, 16, 0);
      simple_op(SLOT_OP_COMMIT_MODE, 16, 0);
      cycles(3 * ROUND);
      expect_eq("slot_stop pulses", stop_pulses - stops, 2);
      expect_eq("late pulses", late_pulses > lates, 1);
      // disable
      simple_op(SLOT_OP_DISABLE, 0, 0);
      wait_state(0, SLOT_IDLE);
      simple_op(SLOT_OP_DISABLE, 0, 0);
      clear_next.valid = 1;
      clear_next.slot  = 6'(16);
      clear_next.clear = 6'b011000;
      cycles(8);
      check_counters("lifecycle");
    endtask

    // Single errors in idle slots are found only by the scrubber. Double errors planted in the
    // state words of every held running slot would fault it if the scrubber read them.
    task automatic test_scrub();
      int u0 = uncorrected;
      int planted[$];
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (state[s] == SLOT_IDLE && $urandom_range(1) == 1) begin
          int w = $urandom_range(CTX_WORDS - 1);
          inject(s, w, 1);
          planted.push_back(s * CTX_WORDS + w);
        end
      end
      inject_held_double = 1;
      vif.cfg.scrub_interval <= 16'd1;
      vif.cfg.scrub_enable   <= 1;
      cycles(12 * ROUND);
      inject_held_double = 0;
      vif.cfg.scrub_enable <= 0;
      cycles(2 * ROUND);
      foreach (planted[i]) found(planted[i] / CTX_WORDS, planted[i] % CTX_WORDS);
      expect_eq("no faults from held state words", uncorrected - u0, 0);
      check_counters("scrub");
      check_memory("scrub");
    endtask

    // HOST WRITES AGAINST THE SCRUBBER, LOAD FIXES AND STORES
    // Idle slots share their banks with running slots, so host half writes compete with scrub
    // accesses, load write-backs and store drains for one port. A few running slots are faulted
    // first, and each takes a host write while the load that sends its report corrects a word.
    task automatic test_host_contention();
      int idle[$];
      int fault_slots[$];
      bit engaged_bank[NUM_ENGINE];
      bit fault_bank[NUM_ENGINE];
      slot_req_t r;
      host_op op;
      foreach (engaged_bank[e]) begin
        engaged_bank[e] = 0;
        fault_bank[e]   = 0;
      end
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (engaged(s)) engaged_bank[engine_of(s)] = 1;
      end
      for (int s = 0; s < NUM_SLOT; s++) begin
        int e = engine_of(s);
        if (state[s] == SLOT_IDLE && engaged_bank[e]) idle.push_back(s);
        if (state[s] == SLOT_RUNNING && mode[s] == ENGINE_NORMAL && !fault_bank[e]
            && fault_slots.size() < 3) begin
          fault_slots.push_back(s);
          fault_bank[e] = 1;
        end
      end
      expect_eq("idle slots beside engaged ones", idle.size() >= 8, 1);
      expect_eq("running slots to fault", fault_slots.size(), 3);

      // host write during the report load
      // Every writable word carries a single error, so the load's write-backs run past the first
      // shared cycle. The scrubber is still off, so the host write is the one waiting for them.
      foreach (fault_slots[i]) begin
        int s = fault_slots[i];
        int w = $urandom_range(CTX_CTRL);
        int load_phase = (s / NUM_ENGINE + NUM_PHASE - 1) % NUM_PHASE;
        wait_quiet();
        inject(s, CTX_MODE, 2);
        read_word(s, CTX_MODE, 1);
        for (int fix = CTX_PARAM; fix <= CTX_CTRL; fix++) inject(s, fix, 1);
        wait_round_cycle(load_phase * PHASE_CYCLES + LOAD_READ_FIRST + 2);
        r = '0;
        r.op = SLOT_OP_WRITE;
        r.slot = 6'(s);
        r.word = 3'(w);
        r.hi = 1'($urandom);
        r.strb = 4'($urandom);
        r.wdata = $urandom;
        host(r, 0, op);
        expect_eq($sformatf("slot %0d report sent", s), report[s], 0);
      end

      // random half writes and reads
      vif.cfg.scrub_interval <= 16'd1;
      vif.cfg.scrub_enable   <= 1;
      for (int n = 0; n < 480; n++) begin
        int s = idle[$urandom_range(idle.size()-1)];
        bit quiet = active && rcycle % PHASE_CYCLES >= 20 && rcycle % PHASE_CYCLES < 60;
        if (n % 24 == 0) vif.cfg.scrub_interval <= 16'($urandom_range(3));
        if (n % 8 == 0) plant_single(s, $urandom_range(CTX_WORDS - 1));
        if (n % 8 == 4 && quiet) begin
          int run = $urandom_range(NUM_SLOT - 1);
          int words[4] = '{CTX_PARAM, CTX_RATE_A, CTX_RATE_B, CTX_MODE};
          if (state[run] == SLOT_RUNNING) plant_single(run, words[$urandom_range(3)]);
        end
        r = '0;
        r.slot = 6'(s);
        r.hi = 1'($urandom);
        if ($urandom_range(4) == 0) begin
          r.op   = SLOT_OP_READ;
          r.word = 3'($urandom_range(CTX_WORDS - 1));
        end else begin
          r.op = SLOT_OP_WRITE;
          r.word = 3'($urandom_range(CTX_CTRL));
          r.strb = 4'($urandom);
          r.wdata = $urandom;
        end
        host(r, 0, op);
      end
      vif.cfg.scrub_enable <= 0;
      cycles(16);

      // every word back, then clear the double errors through a refused arm
      foreach (idle[i]) begin
        for (int w = 0; w < CTX_WORDS; w++) read_word(idle[i], w);
      end
      foreach (fault_slots[i]) begin
        write_word(fault_slots[i], CTX_CTRL, 64'h0);
        simple_op(SLOT_OP_ARM, fault_slots[i], 1);
      end
      cycles(2 * ROUND);
      check_counters("host contention");
      check_memory("host contention");
    endtask

    // Phase cycles 20 to 39, clear of every load read and write-back
    task automatic wait_quiet();
      do
        @(negedge vif.clk_i);
      while (!(active && rcycle % PHASE_CYCLES >= 20 && rcycle % PHASE_CYCLES < 40));
    endtask

    // A word already carrying a planted error is left alone, so the model and memory agree
    function void plant_single(int slot, int word);
      if (flip[slot][word] == '0) inject(slot, word, 1);
    endfunction

    // Adds pulses on the given cycles of the next round and checks the overruns and rests that
    // follow over three rounds.
    task automatic extra_dones(string what, int at[$], int want);
      int pulses = overrun_pulses;
      int rests = dut_rests;
      wait_round_cycle(20);
      extra_glo   = at;
      extra_round = round_no + 1;
      cycles(3 * ROUND);
      expect_eq({what, ": overrun pulses"}, overrun_pulses - pulses, want);
      expect_eq({what, ": rest cycles"}, dut_rests - rests, 0);
    endtask

    // The periodic done moves from the last round cycle to cycle 100, so every round starts
    // late and back to back, with no overrun.
    task automatic test_overrun();
      int pulses = overrun_pulses;
      int rests = dut_rests;
      wait_round_cycle(100);
      next_glo = now + 1;
      cycles(4 * ROUND);
      expect_eq("shifted: overrun pulses", overrun_pulses - pulses, 0);
      expect_eq("shifted: rest cycles", dut_rests - rests, 0);
      extra_dones("two dones in a round", '{180}, 1);
      extra_dones("done on the last cycle", '{ROUND - 1}, 1);
      extra_dones("three dones in a round", '{150, 200}, 2);
      extra_dones("done before the waiting one", '{50}, 1);
      extra_round = -1;

      // FIRST CYCLE OF A ROUND
      // The periodic done moves onto the first cycle of the round begun for the waiting block,
      // which passes over that block once. From then on each round's block was taken by the
      // round before, so only the extra dones count.
      wait_round_cycle(150);
      pulses   = overrun_pulses;
      next_glo = now + ROUND - rcycle;
      cycles(4 * ROUND);
      expect_eq("first cycle: overrun pulses", overrun_pulses - pulses, 1);
      expect_eq("first cycle: rest cycles", dut_rests - rests, 0);
      extra_dones("done after a replayed waiting one", '{150}, 1);
      extra_dones("done on the last cycle after a replayed one", '{ROUND - 1}, 1);
      extra_dones("two dones after a replayed waiting one", '{100, 200}, 2);
      extra_round = -1;
      expect_eq("overrun pulses", overrun_pulses, overruns);
      cycles(2 * ROUND);
      check_counters("overrun");
    endtask

    // HARDWARE COMMIT AND CLONE HELPERS
    // An idle slot with no planted error, an ordinary engine and no use in the list
    function int free_slot(int avoid[$] = {});
      for (int n = 0; n < NUM_SLOT; n++) begin
        int s = (n * 7 + 5) % NUM_SLOT;
        bit clean = 1;
        for (int w = 0; w < CTX_WORDS; w++) begin
          if (flip[s][w] != '0) clean = 0;
        end
        if (state[s] == SLOT_IDLE && clean && mode[s] == ENGINE_NORMAL && !(s inside {avoid}))
          return s;
      end
      fail("no free slot left");
      return 0;
    endfunction

    task automatic arm_owned(int slot, band_e band, bit rate_hw, bit mode_hw);
      ctx_param_t p = good_param(slot, band, 4);
      p.rate_hw = rate_hw;
      p.mode_hw = mode_hw;
      setup_slot(slot, p, good_ctrl());
      simple_op(SLOT_OP_ARM, slot);
      hw_rate[slot] = rate_hw;
      hw_mode[slot] = mode_hw;
    endtask

    function hw_op queue_hw(bit mode_channel, int slot, int generation, bit expect_refused);
      hw_op op = new();
      op.mode_channel = mode_channel;
      op.slot = slot;
      op.generation = 4'(generation);
      op.rate_a = ctx_rate_a_t'({$urandom, $urandom});
      op.rate_b = ctx_rate_b_t'({$urandom, $urandom});
      op.mode = ctx_mode_t'({$urandom, $urandom});
      op.expect_refused = expect_refused;
      if (mode_channel) mode_q.push_back(op);
      else rate_q.push_back(op);
      return op;
    endfunction

    task automatic hw_commit(bit mode_channel, int slot, int generation, bit expect_refused);
      hw_op op = queue_hw(mode_channel, slot, generation, expect_refused);
      while (!op.done) @(negedge vif.clk_i);
    endtask

    task automatic wait_free(int slot);
      while (req_rate[slot] != mir_rate[slot] || req_mode[slot] != mir_mode[slot])
        @(negedge vif.clk_i);
    endtask

    // Returns just after the slot's write-back, so its next store answers a load still to come
    task automatic after_store(int slot);
      while (!held[slot]) @(negedge vif.clk_i);
      while (held[slot]) @(negedge vif.clk_i);
    endtask

    function store_override_t source_words(int chip, bit [31:0] frac, bit [31:0] code_rate);
      store_override_t o;
      o.pending = 0;
      o.carr = ctx_carr_t'({$urandom, $urandom});
      o.rates.code_rate = code_rate;
      o.rates.carr_rate = $urandom;
      o.code.epoch = $urandom;
      o.code.frac = frac;
      o.chip = 10'(chip);
      o.ms_in_bit = 5'($urandom_range(19));
      o.behind = 0;
      o.spacing = 3'($urandom);
      o.wipe = 1'($urandom);
      o.repeated = 0;
      return o;
    endfunction

    function clone_req_t clone_request(int source, int target);
      clone_req_t c = '0;
      c.source = 6'(source);
      c.target = 6'(target);
      c.antenna = 2'($urandom);
      c.code_offset = $signed($urandom_range(2000)) - 1000;
      c.carr_offset = $urandom;
      c.freq_offset = $urandom;
      c.int_len = 5'd1;
      c.profile = 3'($urandom);
      return c;
    endfunction

    // Hands a clone to the driver and waits until the unit takes it
    task automatic start_clone(clone_req_t c);
      clone_next = c;
      clone_next_valid = 1;
      while (clone_next_valid) @(negedge vif.clk_i);
    endtask

    // Starts a clone and waits for its end
    task automatic clone(clone_req_t c, clone_status_t want, string what);
      int n = 0;
      start_clone(c);
      while (clone_phase != CLONE_IDLE && n < 8 * ROUND) begin
        @(negedge vif.clk_i);
        n++;
      end
      @(negedge vif.clk_i);
      if (clone_phase != CLONE_IDLE) fail({what, ": clone never ended"});
      expect_eq({what, ": clone outcome"}, clone_flags, want);
    endtask

    // The source's next three stores stay pending, so a clone of it waits for its capture
    task automatic postpone_capture(int source);
      store_override_t o;
      after_store(source);
      for (int n = 0; n < 3; n++) begin
        o = source_words(5, $urandom, 32'h0100_0000);
        o.pending = 1;
        overrides[source].push_back(o);
      end
    endtask

    // A clone whose source stops before the capture ends aborted
    task automatic expect_abort(int source, string what);
      for (int n = 0; n < 8 && clone_phase != CLONE_IDLE; n++) @(negedge vif.clk_i);
      expect_eq(what, clone_flags, 4'b0010);
      overrides[source].delete();
    endtask

    function bit [63:0] bank_data(int s, int w);
      return vif.mem[engine_of(s)][addr_of(s, w)][63:0];
    endfunction

    // Words of a slot in the banks, compared with the model
    function void check_slot_words(int s, string what);
      for (int w = 0; w < CTX_WORDS; w++) begin
        expect_eq($sformatf("%s: slot %0d word %0d", what, s, w), vif.mem[engine_of(s)][addr_of(s, w
                  )], secded::encode(mem[s][w]));
      end
    endfunction

    // HARDWARE COMMITS
    // Every refusal case on both ports, the owner rule both ways and three requesters at once.
    task automatic test_hw_commits();
      int owned = free_slot();
      int host_slot = free_slot('{owned});
      int idle = free_slot('{owned, host_slot});
      int mixed;
      int g;
      hw_op rate_op;
      hw_op mode_op;
      host_op op;
      slot_req_t r;
      arm_owned(owned, BAND_GLO, 1, 1);
      arm_owned(host_slot, BAND_GLO, 0, 0);
      mixed = free_slot('{owned, host_slot, idle});
      arm_owned(mixed, BAND_GPS, 1, 0);
      wait_state(owned, SLOT_RUNNING);
      wait_state(host_slot, SLOT_RUNNING);
      g = generation[owned];

      hw_commit(0, owned, g, 0);
      hw_commit(1, owned, g, 0);
      hw_commit(0, owned, g, 1);  // pending
      hw_commit(1, owned, g, 1);
      wait_free(owned);
      hw_commit(0, owned, g + 1, 1);  // generation
      hw_commit(1, owned, g - 1, 1);
      hw_commit(0, host_slot, generation[host_slot], 1);  // host-owned
      hw_commit(1, host_slot, generation[host_slot], 1);
      hw_commit(0, idle, generation[idle], 1);  // neither armed nor running
      hw_commit(1, idle, generation[idle], 1);
      hw_commit(0, NUM_SLOT + 2, 0, 1);  // no such slot
      simple_op(SLOT_OP_COMMIT_RATE, owned, 1);  // the host may not commit an owned channel
      simple_op(SLOT_OP_COMMIT_MODE, mixed, 0);
      wait_state(mixed, SLOT_RUNNING);
      hw_commit(1, mixed, generation[mixed], 1);
      hw_commit(0, mixed, generation[mixed], 0);

      // rate, mode and host requests in the same cycle
      wait_free(owned);
      wait_free(host_slot);
      wait_free(mixed);
      for (int n = 0; n < 6; n++) begin
        wait_round_cycle(20 + 37 * n);
        rate_op = queue_hw(0, (n % 2) ? owned : mixed, generation[(n%2)?owned : mixed], 0);
        mode_op = queue_hw(1, owned, generation[owned], 0);
        r = '0;
        r.op = (n % 2) ? SLOT_OP_COMMIT_MODE : SLOT_OP_READ;
        r.slot = 6'(host_slot);
        r.word = 3'(CTX_PARAM);
        r.mode = ctx_mode_t'({$urandom, $urandom});
        host(r, 0, op);
        while (!rate_op.done || !mode_op.done) @(negedge vif.clk_i);
        wait_free(owned);
        wait_free(host_slot);
        wait_free(mixed);
      end
      cycles(2 * ROUND);
      expect_eq("refused commit pulses", hw_refused_pulses, hw_refused_expect);
      check_counters("hardware commits");
      check_memory("hardware commits");
    endtask

    // Rate commits of the loops answered around the copy cycle, each beside a host request and a
    // mode commit that compete for the sequencer. The loads show which ones the copy took.
    task automatic test_hw_copy_cutoff();
      int slots[$];
      int hits[int];
      int attempt = 0;
      int avoid[$];
      for (int n = 0; n < 4; n++) begin
        int s = free_slot(avoid);
        avoid.push_back(s);
        arm_owned(s, BAND_GLO, 1, 1);
        slots.push_back(s);
      end
      foreach (slots[i]) wait_state(slots[i], SLOT_RUNNING);
      while (attempt < 48 && (attempt < 12 || !hits.exists(
          COPY_CYCLE - 1
      ) || !hits.exists(
          COPY_CYCLE
      ))) begin
        int   s = slots[attempt%slots.size()];
        int   other = slots[(attempt+1)%slots.size()];
        hw_op rate_op;
        hw_op mode_op;
        while (req_rate[s] != mir_rate[s] || req_mode[other] != mir_mode[other])
        @(negedge vif.clk_i);
        wait_round_cycle(171 + attempt % 19);
        if (attempt % 3 != 0) begin
          slot_req_t r = '0;
          host_op op = new();
          r.valid = 1;
          r.op = SLOT_OP_READ;
          r.slot = 6'(s);
          r.word = 3'(CTX_PARAM);
          op.req = r;
          host_q.push_back(op);
        end
        if (attempt % 2 == 0) mode_op = queue_hw(1, other, generation[other], 0);
        rate_op = queue_hw(0, s, generation[s], 0);
        while (!rate_op.done) @(negedge vif.clk_i);
        hits[rate_op.rsp_cycle]++;
        attempt++;
      end
      check_cutoff(hits, "hardware copy cutoff", " rate");
      cycles(3 * ROUND);
      foreach (slots[i]) begin
        simple_op(SLOT_OP_DISABLE, slots[i]);
        wait_state(slots[i], SLOT_IDLE);
      end
      expect_eq("refused commit pulses", hw_refused_pulses, hw_refused_expect);
    endtask

    // CLONE
    task automatic test_clone();
      int gps_source;
      int glo_source;
      int running_slot;
      int target;
      int avoid[$];
      clone_req_t c;
      store_override_t o;
      int postponed;
      int gen;
      ctx_ctrl_t target_ctrl;
      ctx_code_t target_code;
      int second;
      int helper;
      int report_phase;
      int repeat_target;
      int captures;
      bit [15:0] block_n;
      store_override_t repeat_block;
      ctx_ctrl_t source_ctrl;
      ctx_param_t target_param;
      ctx_rates_t target_rates;
      longint x;
      bit [63:0] phase;

      glo_source = free_slot();
      avoid.push_back(glo_source);
      gps_source = free_slot(avoid);
      avoid.push_back(gps_source);
      arm_owned(glo_source, BAND_GLO, 1, 0);
      arm_owned(gps_source, BAND_GPS, 0, 1);
      wait_state(glo_source, SLOT_RUNNING);
      wait_state(gps_source, SLOT_RUNNING);
      running_slot = gps_source;
      target = free_slot(avoid);
      avoid.push_back(target);

      // rejections, each alone
      c = clone_request(glo_source, running_slot);
      clone(c, '{rejected: 1, default: 0}, "busy target");
      c = clone_request(glo_source, glo_source);
      clone(c, '{rejected: 1, default: 0}, "source is target");
      c = clone_request(NUM_SLOT + 1, target);
      clone(c, '{rejected: 1, default: 0}, "no such source");
      c = clone_request(glo_source, NUM_SLOT);
      clone(c, '{rejected: 1, default: 0}, "no such target");
      c = clone_request(glo_source, target);
      c.int_len = 0;
      clone(c, '{rejected: 1, default: 0}, "int_len 0");
      c.int_len = 21;
      clone(c, '{rejected: 1, default: 0}, "int_len 21");
      c = clone_request(glo_source, target);
      c.code_offset = 65537;
      clone(c, '{rejected: 1, default: 0}, "code offset above a chip");
      c.code_offset = -65537;
      clone(c, '{rejected: 1, default: 0}, "code offset below a chip");
      c = clone_request(free_slot(avoid), target);
      c.int_len = 0;
      clone(c, '{rejected: 1, default: 0}, "rejection before abort");
      c.int_len = 1;
      clone(c, '{aborted: 1, default: 0}, "idle source");

      // capture at the next write-back, with a one-chip borrow and the ms-in-bit wrapping back
      after_store(glo_source);
      o = source_words(0, 32'd100, 32'h0100_0000);
      o.ms_in_bit = 0;
      overrides[glo_source].push_back(o);
      c = clone_request(glo_source, target);
      c.code_offset = -65536;
      gen = generation[target];
      clone(c, '{done: 1, default: 0}, "borrow");
      target_code = ctx_code_t'(mem[target][CTX_CODE]);
      target_ctrl = ctx_ctrl_t'(mem[target][CTX_CTRL]);
      expect_eq("borrow: target epoch", target_code.epoch, o.code.epoch - 1);
      expect_eq("borrow: target ms_in_bit", target_ctrl.ms_in_bit, 19);
      expect_eq("borrow: target generation", generation[target], 4'(gen + 1));
      check_slot_words(target, "borrow");
      wait_state(target, SLOT_RUNNING);
      hw_commit(0, target, generation[target] - 1, 1);  // the generation before the clone
      hw_commit(0, target, generation[target], 0);  // rate_hw taken from the source
      simple_op(SLOT_OP_DISABLE, target);
      wait_state(target, SLOT_IDLE);

      // one-block advance that reaches the epoch exactly, then just short of it, with a carry
      postponed = clone_postponed;
      after_store(glo_source);
      o = source_words(GLO_CODE_LEN - 1, 32'h8000_0000, 32'h0200_0000);
      overrides[glo_source].push_back(o);
      o = source_words(GLO_CODE_LEN - 1, 32'h7fff_ffff, 32'h0200_0000);
      o.ms_in_bit = 19;
      overrides[glo_source].push_back(o);
      c = clone_request(glo_source, target);
      c.code_offset = 1;
      clone(c, '{done: 1, default: 0}, "advance onto the epoch");
      expect_eq("advance onto the epoch: postponed", clone_postponed - postponed, 1);
      target_ctrl = ctx_ctrl_t'(mem[target][CTX_CTRL]);
      expect_eq("carry: target chip", target_ctrl.chip, 0);
      expect_eq("carry: target ms_in_bit", target_ctrl.ms_in_bit, 0);
      check_slot_words(target, "carry");
      simple_op(SLOT_OP_DISABLE, target);
      wait_state(target, SLOT_IDLE);

      // pending epoch in the engine, then behind set on the source
      // A GLONASS arm just before leaves a band in the arm path that a GPS clone must not take.
      helper = free_slot(avoid);
      arm_owned(helper, BAND_GLO, 0, 0);
      postponed = clone_postponed;
      after_store(gps_source);
      o = source_words(3, $urandom, $urandom_range(32'h0400_0000));
      o.pending = 1;
      overrides[gps_source].push_back(o);
      o = source_words(GPS_CODE_LEN - 2, $urandom, 32'h0100_0000);
      o.behind = 1;
      o.ms_in_bit = 7;
      overrides[gps_source].push_back(o);
      c = clone_request(gps_source, target);
      c.code_offset = 0;
      clone(c, '{done: 1, default: 0}, "pending and behind");
      expect_eq("pending: postponed", clone_postponed - postponed, 1);
      target_ctrl = ctx_ctrl_t'(mem[target][CTX_CTRL]);
      expect_eq("behind: target ms_in_bit", target_ctrl.ms_in_bit, 6);
      check_slot_words(target, "behind");

      // the target as a source, with chips that only the GPS code has
      wait_state(target, SLOT_RUNNING);
      second = free_slot(avoid);
      after_store(target);
      overrides[target].push_back(source_words(700, $urandom, 32'h0100_0000));
      c = clone_request(target, second);
      c.int_len = 20;
      clone(c, '{done: 1, default: 0}, "clone of a clone");
      check_slot_words(second, "clone of a clone");
      simple_op(SLOT_OP_DISABLE, second);
      simple_op(SLOT_OP_DISABLE, helper);
      wait_state(second, SLOT_IDLE);
      wait_state(helper, SLOT_IDLE);

      // the target is reserved while the clone waits, and a start meanwhile is ignored
      simple_op(SLOT_OP_DISABLE, target);
      wait_state(target, SLOT_IDLE);
      setup_slot(target, good_param(target, BAND_GLO, 6), good_ctrl());
      postpone_capture(glo_source);
      start_clone(clone_request(glo_source, target));
      cycles(4);
      simple_op(SLOT_OP_ARM, target, 1);
      start_clone(clone_request(gps_source, target));
      expect_eq("second start ignored", clone_cur.source, glo_source);

      // the source stops before the capture
      simple_op(SLOT_OP_DISABLE, glo_source);
      wait_state(glo_source, SLOT_IDLE);
      expect_abort(glo_source, "disabled source aborts");

      // a faulted target is busy until its fault record is written
      report_phase = (target / NUM_ENGINE + NUM_PHASE - 1) % NUM_PHASE;
      wait_round_cycle(report_phase * PHASE_CYCLES + 20);
      inject(target, CTX_MODE, 2);
      read_word(target, CTX_MODE, 1);
      expect_eq("target report due", report[target], 1);
      c = clone_request(gps_source, target);
      clone(c, '{rejected: 1, default: 0}, "target with its report due");
      while (report[target]) @(negedge vif.clk_i);

      // the source faults before the capture
      postpone_capture(gps_source);
      start_clone(clone_request(gps_source, target));
      inject(gps_source, CTX_RATE_A, 2);
      wait_state(gps_source, SLOT_FAULTED);
      expect_abort(gps_source, "faulted source aborts");
      while (report[gps_source]) @(negedge vif.clk_i);
      arm_owned(gps_source, BAND_GPS, 0, 1);
      wait_state(gps_source, SLOT_RUNNING);

      // a source mid-integration with random words, onto the faulted target, which the clone's
      // writes repair
      c = clone_request(gps_source, target);
      c.int_len = 20;
      clone(c, '{done: 1, default: 0}, "random source words");
      check_slot_words(target, "random source words");

      // a GPS source loaded for a bus block that it has already processed
      // The clone starts after that load, so the store of the repeated block, which carries the
      // words of block n as loaded, is the capture. The store of block n itself follows it.
      repeat_target = free_slot(avoid);
      avoid.push_back(repeat_target);
      captures = clone_repeat_captures;
      after_store(gps_source);
      o = source_words(200, $urandom, 32'h0100_0000);
      overrides[gps_source].push_back(o);
      repeat_block = source_words(0, 0, 0);
      repeat_block.repeated = 1;
      overrides[gps_source].push_back(repeat_block);
      overrides[gps_source].push_back(source_words(900, $urandom, 32'h0200_0000));
      after_store(gps_source);
      source_ctrl = ctx_ctrl_t'(mem[gps_source][CTX_CTRL]);
      block_n = source_ctrl.next_block;
      while (!held[gps_source]) @(negedge vif.clk_i);
      c = clone_request(gps_source, repeat_target);
      c.code_offset = 0;
      clone(c, '{done: 1, default: 0}, "repeated block");
      expect_eq("repeated block: captures from the repeated store",
                clone_repeat_captures - captures, 1);
      target_param = ctx_param_t'(bank_data(repeat_target, CTX_PARAM));
      target_rates = ctx_rates_t'(bank_data(repeat_target, CTX_RATES));
      target_code = ctx_code_t'(bank_data(repeat_target, CTX_CODE));
      target_ctrl = ctx_ctrl_t'(bank_data(repeat_target, CTX_CTRL));
      x = (longint'(200) << 32) + longint'(o.code.frac) + 64 * longint'(o.rates.code_rate);
      phase = {o.carr.cycles, o.carr.frac} + 64'(64 * longint'($signed(o.rates.carr_rate))) +
          64'(longint'(c.carr_offset));
      expect_eq("repeated block: target start block", target_param.start_block, 16'(block_n + 1));
      expect_eq("repeated block: target next block", target_ctrl.next_block, 16'(block_n + 1));
      expect_eq("repeated block: target epoch", target_code.epoch, o.code.epoch);
      expect_eq("repeated block: target code fraction", target_code.frac, x[31:0]);
      expect_eq("repeated block: target chip", target_ctrl.chip, x[41:32]);
      expect_eq("repeated block: target ms_in_bit", target_ctrl.ms_in_bit, o.ms_in_bit);
      expect_eq("repeated block: target code rate", target_rates.code_rate, o.rates.code_rate);
      expect_eq("repeated block: target carrier rate", target_rates.carr_rate,
                32'(o.rates.carr_rate + c.freq_offset));
      expect_eq("repeated block: target carrier phase", bank_data(repeat_target, CTX_CARR), phase);
      check_slot_words(repeat_target, "repeated block");
      simple_op(SLOT_OP_DISABLE, repeat_target);
      wait_state(repeat_target, SLOT_IDLE);

      $display("clone: %0d write-backs postponed, at most %0d cycles from capture to end",
               clone_postponed, clone_latency_max);
      $display("clone: %0d captures from the store of a repeated block", clone_repeat_captures);
      cycles(3 * ROUND);
      check_memory("clone");
      check_counters("clone");
    endtask

    task automatic run();
      vif.rst_ni <= 0;
      vif.glo_done <= 0;
      vif.gps_newest <= 16'($urandom);
      vif.glo_newest <= 16'($urandom);
      vif.store <= '0;
      vif.req <= '0;
      vif.rate_commit <= '0;
      vif.mode_commit <= '0;
      vif.clone <= '0;
      vif.clear <= '0;
      vif.cfg <= '0;
      vif.inject_count = 0;
      rcycle = ROUND - 1;
      glo_period = ROUND;
      next_glo = 40;
      extra_round = -1;
      repeat (3) @(negedge vif.clk_i);
      vif.rst_ni <= 1;
      fork
        forever begin
          @(negedge vif.clk_i);
          step();
        end
      join_none
      test_init();
      test_host_rw();
      test_arm_checks();
      test_run_and_commit();
      test_copy_cutoff();
      test_single_error();
      test_double_error();
      test_lifecycle_events();
      test_scrub();
      test_host_contention();
      test_overrun();
      test_hw_commits();
      test_hw_copy_cutoff();
      test_clone();
      expect_eq("slot_stop pulses total", stop_pulses, stop_expect);
      expect_eq("refused commit pulses total", hw_refused_pulses, hw_refused_expect);
      $display("commit words shown by a load before their response: %0d", landed_words);
      $display("sched unit test: %0d checks, %0d errors", checks, errors);
      if (errors != 0) $error("sched unit test FAILED");
      else $display("sched unit test PASSED");
    endtask
  endclass

endpackage
