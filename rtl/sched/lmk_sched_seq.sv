// Round and phase counter, context memory initialization and the bank port timing.
module lmk_sched_seq
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_sched_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        glo_done_i,
    output sched_time_t time_o,
    output round_ahead_t ahead_o,
    output bank_ctl_t   bank_ctl_o,
    output logic        copy_o,       // request numbers are copied on this edge
    output logic        init_done_o,
    output logic        overrun_o
);

  `include "lmk_assert.svh"

  localparam logic [ROUND_W-1:0] LAST_CYCLE = ROUND_W'(ROUND_CYCLES - 1);
  localparam logic [BANK_ADDR_W-1:0] LAST_ADDR = BANK_ADDR_W'(BANK_WORDS - 1);

  logic [    ROUND_W-1:0] round_q;
  logic [    ROUND_W-1:0] round_d;
  logic                   active_q;  // a round is in progress
  logic                   active_d;
  logic                   started_q;  // at least one round has started
  logic                   pending_q;  // a completed block waits for the round's end
  logic                   pending_d;
  logic                   unreplayed_q;  // no round start has taken the newest block yet
  logic                   unreplayed_d;
  logic                   overrun_q;
  logic                   overrun_d;
  logic                   init_q;
  logic [BANK_ADDR_W-1:0] init_addr_q;
  logic                   round_end;
  logic                   round_first;
  logic                   round_start_q;  // equals round_first
  logic                   open_q;
  logic                   due_q;
  logic                   step_q;
  logic                   rest_d;  // the counter rests on the last cycle in the next cycle
  logic                   start;
  logic [    CYCLE_W-1:0] cycle;
  logic [    PHASE_W-1:0] phase;

  // ROUND COUNTER
  // Between rounds the counter rests on the last cycle, which no fixed port step uses.
  assign round_end = active_q && (round_q == LAST_CYCLE);
  assign round_first = active_q && (round_q == '0);
  assign start = (glo_done_i && (!active_q || round_end)) || (pending_q && round_end);

  always_comb begin
    round_d   = round_q;
    active_d  = active_q;
    pending_d = pending_q;

    if (start) begin
      round_d   = '0;
      active_d  = 1'b1;
      pending_d = 1'b0;
    end else if (round_end) begin
      active_d = 1'b0;
    end else if (active_q) begin
      round_d = round_q + 1'b1;
    end

    if (glo_done_i && active_q && !round_end) begin
      pending_d = 1'b1;
    end
  end

  // PASSED BLOCKS
  // The rings take their newest block on the first cycle of a round, a block completing in that
  // same cycle included. A completion therefore passes over the previous block when no first
  // cycle has fallen since that block completed, even if a round was begun for it.
  assign unreplayed_d = glo_done_i ? !round_first : (unreplayed_q && !round_first);
  assign overrun_d = glo_done_i && unreplayed_q;

  // Round start and the look-ahead for the rings leave registers of their own.
  assign rest_d = !active_d || (round_d == LAST_CYCLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_start_q <= 1'b0;
      open_q        <= 1'b1;
      due_q         <= 1'b0;
      step_q        <= 1'b0;
    end else begin
      round_start_q <= start;
      open_q        <= rest_d;
      due_q         <= pending_d && active_d && (round_d == LAST_CYCLE);
      step_q        <= !rest_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q      <= LAST_CYCLE;
      active_q     <= 1'b0;
      started_q    <= 1'b0;
      pending_q    <= 1'b0;
      unreplayed_q <= 1'b0;
      overrun_q    <= 1'b0;
    end else begin
      round_q      <= round_d;
      active_q     <= active_d;
      started_q    <= started_q || start;
      pending_q    <= pending_d;
      unreplayed_q <= unreplayed_d;
      overrun_q    <= overrun_d;
    end
  end

  assign cycle = round_q[CYCLE_W-1:0];
  assign phase = round_q[ROUND_W-1:CYCLE_W];

  assign time_o.round_start = round_start_q;
  assign ahead_o.open = open_q;
  assign ahead_o.due = due_q;
  assign ahead_o.step = step_q;
  assign time_o.phase = phase;
  assign time_o.cycle = cycle;
  assign time_o.running = started_q;

  // The copy register loads on the edge ending cycle COPY_CYCLE - 1, so a commit whose response
  // pulse is on COPY_CYCLE (BVALID one cycle later) misses it.
  assign copy_o = active_q && (round_q == ROUND_W'(COPY_CYCLE - 1));
  assign overrun_o = overrun_q;

  // INITIALIZATION WALK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == LAST_ADDR) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // BANK PORT TIMING
  assign bank_ctl_o.init = init_q;
  assign bank_ctl_o.init_addr = init_addr_q;
  assign bank_ctl_o.load_read = active_q
      && (cycle >= CYCLE_W'(LOAD_READ_FIRST))
      && (cycle <= CYCLE_W'(LOAD_READ_LAST));
  assign bank_ctl_o.load_first = active_q && (cycle == CYCLE_W'(LOAD_READ_FIRST));
  assign bank_ctl_o.load_word = CTX_ADDR_W'(cycle - CYCLE_W'(LOAD_READ_FIRST));
  assign bank_ctl_o.load_phase = phase + 1'b1;
  assign bank_ctl_o.deliver = active_q && (cycle == CYCLE_W'(LOAD_CYCLE - 1));
  assign bank_ctl_o.shared_open = (cycle >= CYCLE_W'(SHARED_FIRST));

  // ASSERTIONS
  `LMK_ASSERT(a_overrun_in_round, overrun_q |-> $past(active_q), clk_i, rst_ni)
  `LMK_ASSERT(a_overrun_passed, overrun_q |-> $past(glo_done_i && (pending_q || round_first)),
              clk_i, rst_ni)
  `LMK_PROVE(p_unreplayed_waits, !unreplayed_q || pending_q || round_first, clk_i, rst_ni)
  `LMK_ASSERT(a_pending_starts, (pending_q && round_end) |=> time_o.round_start, clk_i, rst_ni)
  `LMK_PROVE(p_pending_in_round, !pending_q || active_q, clk_i, rst_ni)
  `LMK_ASSERT(a_start_after_done, (time_o.round_start && !$past(round_end)) |-> $past(glo_done_i),
              clk_i, rst_ni)
  `LMK_ASSERT(a_round_contiguous, (active_q && !round_end) |=> (round_q == $past(round_q) + 1'b1),
              clk_i, rst_ni)
  `LMK_ASSERT(a_init_steps,
              (init_q && (init_addr_q != LAST_ADDR)) |=> (init_q && (init_addr_q == $past
              (init_addr_q) + 1'b1)), clk_i, rst_ni)
  `LMK_ASSERT(a_init_ends, (init_q && (init_addr_q == LAST_ADDR)) |=> !init_q, clk_i, rst_ni)
  `LMK_PROVE(p_init_walk, init_q == (init_done_o == 1'b0), clk_i, rst_ni)
  `LMK_PROVE(p_round_start_reg, round_start_q == round_first, clk_i, rst_ni)
  `LMK_PROVE(p_open_reg, open_q == (!active_q || round_end), clk_i, rst_ni)
  `LMK_PROVE(p_step_reg, step_q == (active_q && !round_end), clk_i, rst_ni)
  `LMK_PROVE(p_due_reg, due_q == (pending_q && round_end), clk_i, rst_ni)
  `LMK_PROVE(p_idle_rests, active_q || (round_q == LAST_CYCLE), clk_i, rst_ni)
  `LMK_COVER(c_overrun, overrun_q, clk_i, rst_ni)
  `LMK_COVER(c_overrun_first_cycle, glo_done_i && round_first && unreplayed_q, clk_i, rst_ni)
  `LMK_COVER(c_replayed_waits, glo_done_i && pending_q && !unreplayed_q, clk_i, rst_ni)
  `LMK_COVER(c_back_to_back, round_end && glo_done_i, clk_i, rst_ni)
  `LMK_COVER(c_shifted_start, round_end && pending_q && !glo_done_i, clk_i, rst_ni)

  initial begin
    assert (SHARED_FIRST + 1 <= LOAD_CYCLE)
    else $error("lmk_sched_seq: load reads end too late for LOAD_CYCLE");
  end

endmodule
