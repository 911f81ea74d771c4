// Round timing and context bank 0 shared by the scheduler harnesses, included in their bodies.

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
