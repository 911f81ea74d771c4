// Request sequencer of the scheduler with its requesters and the shared agent free.
module lmk_sched_host_formal
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_sched_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          init_done_i,
    input slot_req_t                     slot_req_i,
    input slot_life_t     [NUM_SLOT-1:0] life_i,
    input logic           [ BLOCK_W-1:0] gps_newest_i,
    input logic           [ BLOCK_W-1:0] glo_newest_i,
    input rate_commit_t                  rate_commit_i,
    input mode_commit_t                  mode_commit_i,
    input clone_seq_req_t                clone_req_i,
    input ctx_t                          clone_words_i,
    input clone_reserve_t                clone_reserve_i,
    input agent_rsp_t                    agent_rsp_i
);

  `include "lmk_assert.svh"

  // UNIT
  logic           slot_ready;
  slot_rsp_t      slot_rsp;
  logic           rate_ready;
  commit_rsp_t    rate_rsp;
  logic           mode_ready;
  commit_rsp_t    mode_rsp;
  logic           clone_ready;
  clone_seq_rsp_t clone_rsp;
  agent_req_t     agent_req;

  lmk_sched_host u_host (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .slot_req_i         (slot_req_i),
      .slot_req_ready_o   (slot_ready),
      .slot_rsp_o         (slot_rsp),
      .life_i             (life_i),
      .gps_newest_i       (gps_newest_i),
      .glo_newest_i       (glo_newest_i),
      .rate_commit_i      (rate_commit_i),
      .rate_commit_ready_o(rate_ready),
      .rate_commit_rsp_o  (rate_rsp),
      .mode_commit_i      (mode_commit_i),
      .mode_commit_ready_o(mode_ready),
      .mode_commit_rsp_o  (mode_rsp),
      .commit_refused_o   (),
      .clone_req_i        (clone_req_i),
      .clone_ready_o      (clone_ready),
      .clone_rsp_o        (clone_rsp),
      .clone_words_i      (clone_words_i),
      .clone_reserve_i    (clone_reserve_i),
      .agent_req_o        (agent_req),
      .agent_rsp_i        (agent_rsp_i),
      .life_o             ()
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ENVIRONMENT
  // Requesters hold valid until ready, initialization ends once, and the shared agent answers an
  // access of the sequencer within AGENT_WAIT_MAX cycles and only while it is asked. The agent's
  // bound is that of the bank (proved apart) for the scrubber's access and then for this one.
  localparam int unsigned AGENT_WAIT_MAX = 98;
  localparam int unsigned WAIT_W = 8;

  logic              init_done_q;
  logic [       3:0] hold_q;
  logic [WAIT_W-1:0] agent_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      hold_q       <= '0;
      agent_wait_q <= '0;
    end else begin
      init_done_q <= init_done_i;
      hold_q <= {clone_req_i.valid && !clone_ready, mode_commit_i.valid && !mode_ready,
                 rate_commit_i.valid && !rate_ready, slot_req_i.valid && !slot_ready};
      if (agent_req.valid && !agent_rsp_i.done) begin
        agent_wait_q <= (agent_wait_q == '1) ? agent_wait_q : agent_wait_q + 1'b1;
      end else begin
        agent_wait_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!init_done_q || init_done_i);
      assume (!hold_q[0] || slot_req_i.valid);
      assume (!hold_q[1] || rate_commit_i.valid);
      assume (!hold_q[2] || mode_commit_i.valid);
      assume (!hold_q[3] || clone_req_i.valid);
      assume (!agent_rsp_i.done || agent_req.valid);
      assume (agent_wait_q < WAIT_W'(AGENT_WAIT_MAX));
    end
  end

  // CHECKS
  lmk_sched_host_check #(
      .ACCESS_MAX(AGENT_WAIT_MAX)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      ({clone_req_i.valid, mode_commit_i.valid, rate_commit_i.valid, slot_req_i.valid}),
      .ready_i      ({clone_ready, mode_ready, rate_ready, slot_ready}),
      .answer_i     ({clone_rsp.done, mode_rsp.valid, rate_rsp.valid, slot_rsp.valid}),
      .host_commit_i((slot_req_i.op == SLOT_OP_COMMIT_RATE) || (slot_req_i.op == SLOT_OP_COMMIT_MODE))
  );

  logic [3:0]        open_q;
  logic [9:0]        age_q;

  assign open_q = u_check.open_q;
  assign age_q  = u_check.age_q;

  // INDUCTION LEMMAS
  // The sequencer's state against the open request and its age. Each access ends within the
  // agent's bound, so the age in any state is at most the cycles of the accesses done so far.
  // States of the sequencer, in its encoding
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_DECIDE = 3'd1;
  localparam logic [2:0] STATE_ACCESS = 3'd2;
  localparam logic [2:0] STATE_EVAL = 3'd3;
  localparam logic [2:0] STATE_FINISH = 3'd4;

  logic [3:0]       owner_onehot;
  logic [9:0]       spent;  // bound on the cycles of the accesses done

  assign owner_onehot = 4'b1 << u_host.owner_q;
  assign spent        = 10'(u_host.access_q) * 10'(AGENT_WAIT_MAX);

  `LMK_PROVE(p_lemma_agent_valid, agent_req.valid == (u_host.state_q == STATE_ACCESS),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_agent_wait, (u_host.state_q == STATE_ACCESS) || (agent_wait_q == '0),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_open_busy, (u_host.state_q == STATE_IDLE) || (open_q == owner_onehot),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_open_idle, (u_host.state_q != STATE_IDLE)
             || (open_q == {1'b0, mode_rsp.valid, rate_rsp.valid, slot_rsp.valid}), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_state, u_host.state_q <= STATE_FINISH, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_decide_age, (u_host.state_q != STATE_DECIDE) || (age_q == '0), clk_i,
             rst_ni)
  `LMK_PROVE(p_lemma_access_age, (u_host.state_q != STATE_ACCESS)
             || (age_q <= 10'(1) + spent + 10'(agent_wait_q)), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_eval_age, (u_host.state_q != STATE_EVAL) || (age_q <= 10'(1) + spent),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_finish_age, (u_host.state_q != STATE_FINISH)
             || (age_q <= 10'(2) + spent), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_answer_age, (u_host.state_q != STATE_IDLE) || (open_q == '0)
             || (age_q <= 10'(3) + spent), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_accesses, u_host.access_q <= (u_host.clone_write_q ? 4'd8
             : (u_host.req_q.op == SLOT_OP_ARM) ? 4'd5
             : (u_host.req_q.op == SLOT_OP_COMMIT_RATE) ? 4'd2 : 4'd1), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_access_open, (u_host.state_q != STATE_ACCESS) || (u_host.access_q
             < (u_host.clone_write_q ? 4'd8 : (u_host.req_q.op == SLOT_OP_ARM) ? 4'd5
             : (u_host.req_q.op == SLOT_OP_COMMIT_RATE) ? 4'd2 : 4'd1)), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_clone_owner, !u_host.clone_write_q || (u_host.owner_q == OWNER_CLONE), clk_i,
             rst_ni)
  `LMK_PROVE(p_lemma_host_commit, !open_q[0] || u_host.clone_write_q || (u_check.host_commit_q
             == ((u_host.req_q.op == SLOT_OP_COMMIT_RATE) || (u_host.req_q.op == SLOT_OP_COMMIT_MODE))),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_commit_op, !(open_q[1] || open_q[2])
             || ((open_q[1] && (u_host.req_q.op == SLOT_OP_COMMIT_RATE))
             || (open_q[2] && (u_host.req_q.op == SLOT_OP_COMMIT_MODE))), clk_i, rst_ni)

endmodule
