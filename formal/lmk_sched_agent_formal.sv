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

  // The twelve banks of lmk_sched are one module that differs only in the slot numbers it serves,
  // so bank 0 stands for all of them. The lifecycle unit, host port and scrubber are replaced by
  // free inputs, which covers every order in which they can drive the bank.
  localparam int unsigned ENGINE = 0;

  // UNIT
  sched_time_t time_now;
  bank_ctl_t   bank_ctl;
  logic        init_done;
  logic        overrun;
  ctx_load_t   load;
  agent_rsp_t  agent_rsp;
  logic [SLOT_W-1:0] store_slot;

  assign store_slot = SLOT_W'(ENGINE) + SLOT_W'(store_phase_i) * SLOT_W'(NUM_ENGINE);

  lmk_sched_seq u_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .glo_done_i (glo_done_i),
      .time_o     (time_now),
      .bank_ctl_o (bank_ctl),
      .copy_o     (),
      .init_done_o(init_done),
      .overrun_o  (overrun)
  );

  lmk_sched_bank #(
      .ENGINE(ENGINE)
  ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctl_i        (bank_ctl),
      .life_i       (life_i),
      .load_o       (load),
      .store_valid_i(store_valid_i),
      .store_slot_i (store_slot),
      .store_write_i(store_write_i),
      .store_state_i(store_state_i),
      .agent_req_i  (agent_req_i),
      .agent_rsp_o  (agent_rsp),
      .err_o        ()
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ASSUMPTIONS
  // The shared agent holds its request until done and addresses this bank.
  logic       agent_hold_q;
  agent_req_t agent_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_hold_q <= 1'b0;
      agent_held_q <= '0;
    end else begin
      agent_hold_q <= agent_req_i.valid && !agent_rsp.done;
      agent_held_q <= agent_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!agent_hold_q || (agent_req_i == agent_held_q));
      assume (!agent_req_i.valid || (agent_req_i.engine == ENGINE_W'(ENGINE)));
      assume (!agent_req_i.valid || init_done);
    end
  end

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
