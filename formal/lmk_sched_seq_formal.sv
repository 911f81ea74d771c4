// Scheduler round timing and initialization, proved by induction.
module lmk_sched_seq_formal
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic glo_done_i
);

  `include "lmk_assert.svh"

  localparam logic [ROUND_W-1:0] LAST_CYCLE = ROUND_W'(ROUND_CYCLES - 1);

  // UNIT
  sched_time_t time_now;
  logic        init_done;
  logic        overrun;

  lmk_sched_seq u_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .glo_done_i (glo_done_i),
      .time_o     (time_now),
      .bank_ctl_o (),
      .copy_o     (),
      .init_done_o(init_done),
      .overrun_o  (overrun)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // CHECKS
  lmk_sched_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .glo_done_i  (glo_done_i),
      .time_i      (time_now),
      .init_done_i (init_done),
      .overrun_i   (overrun),
      .load_valid_i(1'b0),
      .load_slot_i ('0),
      .life_load_i ('0)
  );

  // INDUCTION LEMMAS
  // The unit's counters against the model's, so that the induction starts only from states the
  // model can reach.
  `LMK_PROVE(p_lemma_active, u_seq.active_q == u_check.active_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_round, u_seq.round_q == (u_check.active_q ? u_check.round_q : LAST_CYCLE),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_pending, u_seq.pending_q == u_check.pending_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_unreplayed, u_seq.unreplayed_q == (u_check.have_block_q && !u_check.taken_q),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_running, !u_check.active_q || u_seq.started_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_init, u_seq.init_q == (u_check.init_count_q != 6'd32), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_init_addr, !u_seq.init_q || (u_seq.init_addr_q == u_check.init_count_q[4:0]),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_due, !u_check.due_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_init_count, u_check.init_count_q <= 6'd32, clk_i, rst_ni)

endmodule
