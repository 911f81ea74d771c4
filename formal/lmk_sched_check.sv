// Round timing, initialization and load checks of the scheduler for one engine's slots.
module lmk_sched_check
  import lmk_pkg::*;
  import lmk_sched_pkg::LOAD_READ_FIRST;
#(
    parameter int unsigned ENGINE = 0
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     glo_done_i,
    input sched_time_t              time_i,
    input logic                     init_done_i,
    input logic                     overrun_i,
    input logic                     load_valid_i,
    input logic        [SLOT_W-1:0] load_slot_i,
    input logic        [NUM_PHASE-1:0] life_load_i   // slot of each phase asks to be loaded
);

  `include "lmk_assert.svh"

  localparam int unsigned ROUND_W = PHASE_W + CYCLE_W;
  localparam logic [ROUND_W-1:0] LAST_CYCLE = ROUND_W'(ROUND_CYCLES - 1);
  localparam int unsigned INIT_CYCLES = 32;
  localparam int unsigned INIT_W = 6;

  // ROUND MODEL
  // A round starts on the cycle after a GLONASS block completes with no round running, or on the
  // cycle after the running round ends when a block completed during it. An overrun is due when
  // a block completes before any round start has taken the previous block, which is then never
  // replayed. A round start takes a block that completes in the same cycle.
  logic               active_q;
  logic [ROUND_W-1:0] round_q;
  logic               pending_q;  // a completed block waits for its round
  logic               round_end;
  logic               start_due;
  logic               start_due_q;
  logic               overrun_due_q;
  logic               have_block_q;  // a block has completed since reset
  logic               taken_q;  // a round start has taken the newest block

  assign round_end = active_q && (round_q == LAST_CYCLE);
  assign start_due = (glo_done_i && (!active_q || round_end)) || (pending_q && round_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      round_q       <= '0;
      pending_q     <= 1'b0;
      start_due_q   <= 1'b0;
      overrun_due_q <= 1'b0;
      have_block_q  <= 1'b0;
      taken_q       <= 1'b0;
    end else begin
      start_due_q   <= start_due;
      overrun_due_q <= glo_done_i && have_block_q && !taken_q;
      if (glo_done_i) begin
        have_block_q <= 1'b1;
        taken_q      <= start_due_q;
      end else if (start_due_q) begin
        taken_q <= 1'b1;
      end
      if (start_due) begin
        active_q  <= 1'b1;
        round_q   <= '0;
        pending_q <= 1'b0;
      end else begin
        if (round_end) begin
          active_q <= 1'b0;
        end else if (active_q) begin
          round_q <= round_q + 1'b1;
        end
        if (glo_done_i && active_q && !round_end) begin
          pending_q <= 1'b1;
        end
      end
    end
  end

  // INITIALIZATION MODEL
  logic [INIT_W-1:0] init_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count_q <= '0;
    end else if (init_count_q != INIT_W'(INIT_CYCLES)) begin
      init_count_q <= init_count_q + 1'b1;
    end
  end

  // LOAD MODEL
  // A slot of phase p is loaded on cycle LOAD_CYCLE of phase p - 1, once per round.
  logic [NUM_PHASE-1:0] loaded_q;
  logic [NUM_PHASE-1:0] asked_q;  // asked in every cycle since the round started
  logic [NUM_PHASE-1:0] load_hit;
  logic                 load_place;

  always_comb begin
    for (int unsigned phase = 0; phase < NUM_PHASE; phase++) begin
      load_hit[phase] = load_valid_i && (load_slot_i == SLOT_W'(ENGINE + phase * NUM_ENGINE));
    end
  end

  assign load_place = !load_valid_i
      || ((time_i.cycle == CYCLE_W'(LOAD_CYCLE))
      && (load_slot_i == SLOT_W'(ENGINE) + SLOT_W'(PHASE_W'(time_i.phase + 1'b1)) * SLOT_W'(NUM_ENGINE)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
      asked_q  <= '0;
    end else if (time_i.round_start) begin
      loaded_q <= load_hit;
      asked_q  <= life_load_i;
    end else begin
      loaded_q <= loaded_q | load_hit;
      asked_q  <= asked_q & life_load_i;
    end
  end

  // SERVICE MODEL
  // On cycle LOAD_READ_FIRST of phase p the slot of phase p + 1 is due when its lifecycle asks for
  // a load, and on cycle LOAD_CYCLE of the same phase it must be loaded exactly when it was due.
  logic [PHASE_W-1:0] round_phase;
  logic [CYCLE_W-1:0] round_cycle;
  logic               due_q;

  assign round_phase = round_q[ROUND_W-1:CYCLE_W];
  assign round_cycle = round_q[CYCLE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= 1'b0;
    end else if (active_q && (round_cycle == CYCLE_W'(LOAD_READ_FIRST))) begin
      due_q <= life_load_i[PHASE_W'(round_phase + 1'b1)];
    end
  end

  // PROPERTIES
  logic time_in_order;
  logic start_in_order;
  logic overrun_in_order;
  logic init_in_bound;
  logic load_once;
  logic load_served;
  logic slot_served;

  assign time_in_order    = !active_q || (time_i.running && ({time_i.phase, time_i.cycle} == round_q));
  assign start_in_order   = time_i.round_start == start_due_q;
  assign overrun_in_order = overrun_i == overrun_due_q;
  assign init_in_bound    = init_done_i == (init_count_q == INIT_W'(INIT_CYCLES));
  assign load_once        = (load_hit & loaded_q) == '0;
  assign load_served      = !round_end || ((asked_q & ~loaded_q) == '0);
  assign slot_served      = !(active_q && (round_cycle == CYCLE_W'(LOAD_CYCLE)))
                         || (load_valid_i == due_q);

  `LMK_PROVE(p_time_in_order, time_in_order, clk_i, rst_ni)
  `LMK_PROVE(p_start_in_order, start_in_order, clk_i, rst_ni)
  `LMK_PROVE(p_overrun_in_order, overrun_in_order, clk_i, rst_ni)
  `LMK_PROVE(p_init_in_bound, init_in_bound, clk_i, rst_ni)
  `LMK_PROVE(p_load_place, load_place, clk_i, rst_ni)
  `LMK_PROVE(p_load_once, load_once, clk_i, rst_ni)
  `LMK_PROVE(p_load_served, load_served, clk_i, rst_ni)
  `LMK_PROVE(p_slot_served, slot_served, clk_i, rst_ni)

  `LMK_ASSERT(a_time_in_order, time_in_order, clk_i, rst_ni)
  `LMK_ASSERT(a_start_in_order, start_in_order, clk_i, rst_ni)
  `LMK_ASSERT(a_overrun_in_order, overrun_in_order, clk_i, rst_ni)
  `LMK_ASSERT(a_init_in_bound, init_in_bound, clk_i, rst_ni)
  `LMK_ASSERT(a_load_place, load_place, clk_i, rst_ni)
  `LMK_ASSERT(a_load_once, load_once, clk_i, rst_ni)
  `LMK_ASSERT(a_load_served, load_served, clk_i, rst_ni)
  `LMK_ASSERT(a_slot_served, slot_served, clk_i, rst_ni)

endmodule
