// Shared access service of one context bank under the scheduler's round timing.
module lmk_sched_agent_formal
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

  // The engine stores only a slot it holds, once the previous store has drained, as the Load and
  // Store sections ask of it.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!store_valid_i || (u_bank.held_q[store_phase_i] && (u_bank.drain_mask_q == '0)));
    end
  end

  // CHECKS
  lmk_sched_agent_check u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(agent_req_i.valid && (agent_req_i.engine == ENGINE_W'(ENGINE))),
      .done_i   (agent_rsp.done)
  );

endmodule
