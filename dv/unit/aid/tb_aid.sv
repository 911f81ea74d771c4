// Random testbench of the aiding intake against a cycle model of the inertial aiding section.
module tb_aid;
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;

  localparam longint unsigned WATCHDOG_DEFAULT = 200_000;
  localparam int unsigned RUN_CYCLES = 150_000;
  localparam int unsigned PHASE_CYCLES = 5_000;
  localparam int unsigned RESET_CYCLE = 97_003;  // a reset in mid-stream
  localparam int unsigned INIT_CYCLES = 48;  // the loops' clear after reset
  localparam int unsigned COUNT_MAX = 65_535;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "lmk_watchdog.svh"

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", watchdog_cycles, text);
  endfunction

  // DUT
  logic                               tvalid;
  logic                               tready;
  logic        [63:0]                 tdata;
  logic                               tlast;
  slot_status_t [NUM_SLOT-1:0]        slot_status;
  logic        [NUM_SLOT-1:0]         rate_hw;
  logic                               init_done;
  aid_wr_t                            wr;
  logic                               wr_ready;
  logic        [NUM_SLOT-1:0][AID_GEN_W-1:0] gen;
  aid_clear_t                         clear;
  aid_status_t                        status;
  logic                               drop;

  lmk_aid dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axis_aid_tvalid_i(tvalid),
      .s_axis_aid_tready_o(tready),
      .s_axis_aid_tdata_i (tdata),
      .s_axis_aid_tlast_i (tlast),
      .slot_status_i      (slot_status),
      .slot_rate_hw_i     (rate_hw),
      .init_done_i        (init_done),
      .wr_o               (wr),
      .wr_ready_i         (wr_ready),
      .gen_o              (gen),
      .clear_i            (clear),
      .status_o           (status),
      .drop_o             (drop)
  );

  // MODEL
  // Every signal is sampled at the falling edge, where it holds its value for the cycle, and the
  // model then takes the rising edge that ends the cycle.
  typedef enum int {
    REASON_RANGE,
    REASON_IDLE,
    REASON_SOFT,
    REASON_GEN,
    REASON_FRAME
  } reason_e;

  typedef struct {
    aid_msg_t        msg;
    longint unsigned second;  // cycle that took the second beat
  } entry_t;

  entry_t          fifo[$];
  int unsigned     beats;
  logic [63:0]     first_beat;
  int unsigned     level;
  bit              init_seen;
  bit              ready_next;
  longint          left_cycle;  // cycle on whose end the last message left
  bit              offered;
  bit              dropping;
  reason_e         verdict;
  aid_msg_t        head;
  logic [NUM_SLOT-1:0][AID_GEN_W-1:0] model_gen;
  slot_status_t [NUM_SLOT-1:0]        last_status;
  longint unsigned taken_count;
  int unsigned     counts[5];
  longint unsigned drops;
  longint unsigned pulses;

  // Figures of the run
  longint unsigned total_taken;
  longint unsigned total_drops[5];
  longint unsigned full_cycles;
  longint unsigned both_drops;
  longint unsigned waits;

  function automatic bit engaged(slot_state_e state);
    return state == SLOT_ARMED || state == SLOT_RUNNING;
  endfunction

  function automatic void model_reset();
    fifo.delete();
    beats = 0;
    level = 0;
    init_seen = 1'b0;
    ready_next = 1'b0;
    left_cycle = -1;
    offered = 1'b0;
    dropping = 1'b0;
    model_gen = '0;
    last_status = '0;
    taken_count = 0;
    foreach (counts[k]) counts[k] = 0;
    drops = 0;
    pulses = 0;
  endfunction

  function automatic bit counter_clear(int unsigned reason);
    if (reason <= REASON_IDLE) return clear.drop_a;
    if (reason <= REASON_GEN) return clear.drop_b;
    return clear.drop_c;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
      if (tready !== 1'b0) fail("TREADY high in reset");
    end else begin
      bit          take;
      bit          push;
      bit          leave;
      bit          passed;
      int unsigned step[5];
      longint      now;

      now = longint'(watchdog_cycles);

      // Outputs of this cycle
      if (tready !== ready_next) fail($sformatf("TREADY %b, expected %b", tready, ready_next));
      if (status.ready !== tready) fail("status ready differs from TREADY");
      if (status.level != AID_LEVEL_W'(level))
        fail($sformatf("level %0d, expected %0d", status.level, level));
      if (gen != model_gen) fail("aiding generations differ");
      if (status.taken != 32'(taken_count))
        fail($sformatf("taken %0d, expected %0d", status.taken, taken_count));
      if ({status.drop_range, status.drop_idle, status.drop_soft, status.drop_gen,
           status.drop_frame} != {16'(counts[0]), 16'(counts[1]), 16'(counts[2]),
                                  16'(counts[3]), 16'(counts[4])})
        fail($sformatf("drop counts %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d",
                       status.drop_range, status.drop_idle, status.drop_soft, status.drop_gen,
                       status.drop_frame, counts[0], counts[1], counts[2], counts[3], counts[4]));
      if (wr.valid !== offered) fail($sformatf("drain valid %b, expected %b", wr.valid, offered));
      if (offered && wr.msg != head) fail("drain message differs from the FIFO head");
      if (drop) pulses++;
      if (pulses > drops) fail("more drop pulses than drops");
      if (level == AID_DEPTH) full_cycles++;
      if (offered && !wr_ready) waits++;

      // Framing
      take = tvalid && tready;
      push = 1'b0;
      foreach (step[k]) step[k] = 0;
      if (take) begin
        beats++;
        if (beats == 1) first_beat = tdata;
        if (tlast) begin
          if (beats == 2) push = 1'b1;
          else step[REASON_FRAME] = 1;
          beats = 0;
        end
      end

      // Head: a drop leaves in the cycle after its check, a passed message when it is taken
      leave = 1'b0;
      if (dropping) begin
        leave = 1'b1;
        step[verdict] = 1;
        total_drops[verdict]++;
        if (step[REASON_FRAME] != 0) both_drops++;
        dropping = 1'b0;
      end else if (offered && wr_ready) begin
        leave = 1'b1;
        total_taken++;
        offered = 1'b0;
      end
      passed = leave && !(step[REASON_RANGE] || step[REASON_IDLE] || step[REASON_SOFT]
                          || step[REASON_GEN]);

      // Check in the cycle after the previous message left, at the earliest in the third cycle
      // after the edge that took the second beat
      if (!leave && !offered && !dropping && fifo.size() != 0 && left_cycle < now
          && now >= longint'(fifo[0].second) + 3) begin
        head = fifo[0].msg;
        void'(fifo.pop_front());
        dropping = 1'b1;
        if (head.slot >= SLOT_W'(NUM_SLOT)) verdict = REASON_RANGE;
        else if (!engaged(slot_status[head.slot].state)) verdict = REASON_IDLE;
        else if (!rate_hw[head.slot]) verdict = REASON_SOFT;
        else if (head.generation != model_gen[head.slot]) verdict = REASON_GEN;
        else dropping = 1'b0;
        offered = !dropping;
      end
      if (leave) left_cycle = now;

      // Counters, the increment over a clear of the same cycle
      if (clear.taken) taken_count = 0;
      if (passed) taken_count++;
      for (int unsigned k = 0; k < 5; k++) begin
        if (counter_clear(k)) counts[k] = 0;
        if (step[k] != 0 && counts[k] < COUNT_MAX) counts[k]++;
        drops += step[k];
      end

      // FIFO and ready
      if (push) begin
        entry_t entry;
        entry.msg.slot = first_beat[5:0];
        entry.msg.generation = first_beat[15:8];
        entry.msg.tag = first_beat[63:16];
        entry.msg.freq = tdata[31:0];
        entry.msg.rate = tdata[63:32];
        entry.second = watchdog_cycles;
        fifo.push_back(entry);
      end
      level = level + int'(push) - int'(leave);
      ready_next = (init_seen || init_done) && level < AID_DEPTH;
      init_seen |= init_done;

      // Aiding generations
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (slot_status[s].generation != last_status[s].generation
            || (engaged(last_status[s].state) && !engaged(slot_status[s].state))) begin
          model_gen[s]++;
        end
      end
      last_status = slot_status;
    end
  end

  // STIMULUS
  // Phases of 5,000 cycles: a slow stream, a stream at full rate, the loops nearly stalled so that
  // the FIFO fills, and a stream of bad framing and dead slots.
  int unsigned phase;
  int unsigned planned;
  int unsigned sent;
  bit          took;

  always @(negedge clk) took <= tvalid && tready;

  task automatic next_beat();
    int unsigned chance;
    chance = (phase == 1) ? 95 : ((phase == 3) ? 70 : 30);
    if ($urandom_range(99) >= chance) return;
    if (sent == planned) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (phase == 3) planned = (pick < 40) ? 1 : ((pick < 55) ? 3 : 2);
      else planned = (pick < 5) ? 1 : ((pick < 9) ? 3 + $urandom_range(2) : 2);
      sent = 0;
    end
    tvalid = 1'b1;
    tdata = {$urandom, $urandom};
    if (sent == 0) begin
      logic [SLOT_W-1:0] slot;
      slot = ($urandom_range(99) < 8) ? SLOT_W'(NUM_SLOT + $urandom_range(15))
          : SLOT_W'($urandom_range(NUM_SLOT - 1));
      tdata[5:0] = slot;
      if (slot < SLOT_W'(NUM_SLOT) && $urandom_range(99) < 85) begin
        tdata[15:8] = model_gen[slot] + AID_GEN_W'($urandom_range(99) < 3);
      end
    end
    sent++;
    tlast = (sent == planned);
  endtask

  task automatic change_slots();
    int unsigned slot;
    int unsigned action;
    if ($urandom_range(99) >= ((phase == 3) ? 20 : 5)) return;
    slot = $urandom_range(NUM_SLOT - 1);
    action = $urandom_range(3);
    if (action == 0 && !engaged(slot_status[slot].state)) begin
      slot_status[slot].state = SLOT_ARMED;
      slot_status[slot].generation++;
      rate_hw[slot] = $urandom_range(9) != 0;
    end else if (action == 1 && slot_status[slot].state == SLOT_ARMED) begin
      slot_status[slot].state = SLOT_RUNNING;
    end else if (action == 2) begin
      slot_status[slot].state = $urandom_range(1) ? SLOT_IDLE : SLOT_FAULTED;
    end else if (action == 3) begin
      slot_status[slot].rate_pending = !slot_status[slot].rate_pending;
    end
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    slot_status = '0;
    rate_hw = '0;
    init_done = 1'b0;
    wr_ready = 1'b0;
    clear = '0;
    planned = 0;
    sent = 0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    while (watchdog_cycles < RUN_CYCLES) begin
      @(posedge clk);
      #1;
      phase = (watchdog_cycles / PHASE_CYCLES) % 4;

      // Reset in mid-stream: the source keeps its beat, the scheduler and loops start again
      if (watchdog_cycles == RESET_CYCLE) begin
        rst_n = 1'b0;
        init_done = 1'b0;
        slot_status = '0;
        rate_hw = '0;
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
        repeat (INIT_CYCLES) begin
          @(posedge clk);
          #1;
        end
      end
      init_done = watchdog_cycles > 60 && (watchdog_cycles < RESET_CYCLE
                                            || watchdog_cycles > RESET_CYCLE + INIT_CYCLES);

      if (tvalid && took) begin
        tvalid = 1'b0;
        tlast = 1'b0;
      end
      if (!tvalid) next_beat();
      wr_ready = (phase == 2) ? ($urandom_range(99) < 2) : ($urandom_range(99) < 60);
      change_slots();
      clear = '0;
      clear.taken = $urandom_range(999) < 3;
      clear.drop_a = $urandom_range(999) < 3;
      clear.drop_b = $urandom_range(999) < 3;
      clear.drop_c = $urandom_range(999) < 3;
    end

    // Drain what is left
    tvalid = 1'b0;
    tlast = 1'b0;
    wr_ready = 1'b1;
    clear = '0;
    repeat (400) @(posedge clk);
    if (level != 0) fail($sformatf("%0d messages left in the FIFO", level));
    if (pulses != drops) fail($sformatf("%0d drop pulses for %0d drops", pulses, drops));
    if (full_cycles == 0) fail("the FIFO never filled");
    if (both_drops == 0) fail("no framing error met a failed check on the same edge");
    for (int k = 0; k < 4; k++) if (total_drops[k] == 0) fail($sformatf("no drop of reason %0d", k));

    $display("tb_aid: %0d taken, drops RANGE %0d IDLE %0d SOFT %0d GEN %0d", total_taken, total_drops[REASON_RANGE], total_drops[REASON_IDLE],
             total_drops[REASON_SOFT], total_drops[REASON_GEN]);
    $display("tb_aid: %0d cycles full, %0d cycles waiting for the loops, %0d double drops",
             full_cycles, waits, both_drops);
    if (errors == 0) $display("TEST PASSED: unit_aid");
    $finish;
  end

endmodule
