// Scheduler round timing and one context bank, with the bank's lifecycle, store and agent inputs free.
module lmk_sched_formal
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_sched_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            glo_done_i,
    input slot_life_t [SLOTS_PER_BANK-1:0] life_i,
    input logic                            store_valid_i,
    input logic       [     PHASE_W-1:0]   store_phase_i,
    input logic                            store_write_i,
    input ctx_state_t                      store_state_i,
    input agent_req_t                      agent_req_i
);

  `include "lmk_assert.svh"

  `include "lmk_sched_round.svh"

  // CHECKS
  logic [NUM_PHASE-1:0] life_load;

  always_comb begin
    for (int unsigned phase = 0; phase < NUM_PHASE; phase++) begin
      life_load[phase] = life_i[phase].load;
    end
  end

  lmk_sched_check #(
      .ENGINE(ENGINE)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .glo_done_i  (glo_done_i),
      .time_i      (time_now),
      .init_done_i (init_done),
      .overrun_i   (overrun),
      .load_valid_i(load.valid),
      .load_slot_i (load.slot),
      .life_load_i (life_load)
  );

  // INDUCTION LEMMAS
  // The unit's counters against the model's, so that the induction starts only from states the
  // model can reach. A slot of phase p is loaded at round cycle load_point(p).
  localparam logic [ROUND_W-1:0] LAST_CYCLE = ROUND_W'(ROUND_CYCLES - 1);

  function automatic logic [ROUND_W-1:0] load_point(input logic [PHASE_W-1:0] phase);
    return {PHASE_W'(phase - 1'b1), CYCLE_W'(LOAD_CYCLE)};
  endfunction

  logic [ROUND_W-1:0] round;
  logic [PHASE_W-1:0] phase;
  logic [CYCLE_W-1:0] cycle;
  logic               between;  // after the load decision of the phase, before its delivery
  logic [NUM_PHASE-1:0] loaded_late;
  logic [NUM_PHASE-1:0] asked_served;

  assign round   = u_check.round_q;
  assign phase   = round[ROUND_W-1:CYCLE_W];
  assign cycle   = round[CYCLE_W-1:0];
  assign between = u_check.active_q && (cycle > CYCLE_W'(LOAD_READ_FIRST))
                && (cycle < CYCLE_W'(LOAD_CYCLE));

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      loaded_late[p]  = !u_check.active_q || (round == '0) || !u_check.loaded_q[p]
                     || (round > load_point(PHASE_W'(p)));
      asked_served[p] = !u_check.active_q || !u_check.asked_q[p] || (round <= load_point(PHASE_W'(p)))
                     || u_check.loaded_q[p];
    end
  end

  `LMK_PROVE(p_lemma_active, u_seq.active_q == u_check.active_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_round, u_seq.round_q == (u_check.active_q ? round : LAST_CYCLE), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_pending, u_seq.pending_q == u_check.pending_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_unreplayed, u_seq.unreplayed_q == (u_check.have_block_q && !u_check.taken_q),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_init, u_seq.init_q == (u_check.init_count_q != 6'd32), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_init_addr, !u_seq.init_q || (u_seq.init_addr_q == u_check.init_count_q[4:0]),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_init_count, u_check.init_count_q <= 6'd32, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_running, !u_check.active_q || u_seq.started_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_load_valid, !u_bank.load_q.valid || (u_check.active_q
             && (cycle == CYCLE_W'(LOAD_CYCLE))
             && (u_bank.load_q.slot == SLOT_W'(ENGINE) + SLOT_W'(PHASE_W'(phase + 1'b1)) * SLOT_W'(NUM_ENGINE))),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_load_phase, !between || (u_bank.load_phase_q == PHASE_W'(phase + 1'b1)), clk_i,
             rst_ni)
  `LMK_PROVE(p_lemma_load_busy, !between || !u_check.asked_q[PHASE_W'(phase + 1'b1)]
             || u_bank.load_busy_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_due, !(u_check.active_q && (cycle > CYCLE_W'(LOAD_READ_FIRST))
             && (cycle <= CYCLE_W'(LOAD_CYCLE))) || (u_bank.load_busy_q == u_check.due_q), clk_i,
             rst_ni)
  `LMK_PROVE(p_lemma_loaded_late, &loaded_late, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_asked_served, &asked_served, clk_i, rst_ni)

endmodule
