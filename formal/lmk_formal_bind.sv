// Binds the formal checkers into the units for simulation.
module lmk_formal_bind;

  bind lmk_rec lmk_rec_check #(
      .RECORDS(FIFO_RECORDS)
  ) u_rec_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg_i),
      .next_seq_i(status_o.next_seq),
      .drop_i    (intake_drop),
      .offer_i   ({acq_valid_i, sync_valid_i, tbase_valid_i, dump_i.valid}),
      .taken_i   ({acq_ready_o, sync_ready_o, tbase_ready_o, dump_ready_o}),
      .wr_index_i(status_o.wr_index),
      .stopped_i (status_o.stopped),
      .awvalid_i (m_axi_awvalid_o),
      .awready_i (m_axi_awready_i),
      .awaddr_i  (m_axi_awaddr_o),
      .wvalid_i  (m_axi_wvalid_o),
      .wready_i  (m_axi_wready_i),
      .wdata_i   (m_axi_wdata_o),
      .wlast_i   (m_axi_wlast_o),
      .bvalid_i  (m_axi_bvalid_i),
      .bready_i  (rst_ni),  // the top's BREADY is this unit's reset
      .bresp_i   (m_axi_bresp_i)
  );

  // Bank 0 only, as in the proof
  bind lmk_sched lmk_sched_check #(
      .ENGINE(0)
  ) u_sched_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .glo_done_i  (glo_done_i),
      .time_i      (time_o),
      .init_done_i (init_done_o),
      .overrun_i   (overrun_o),
      .load_valid_i(load_o[0].valid),
      .load_slot_i (load_o[0].slot),
      .life_load_i ({life[36].load, life[24].load, life[12].load, life[0].load})
  );

  bind lmk_sched_bank lmk_sched_agent_check u_agent_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(agent_req_i.valid && (agent_req_i.engine == ENGINE_W'(ENGINE))),
      .done_i   (agent_rsp_o.done)
  );

  bind lmk_sched_host lmk_sched_host_check u_host_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i ({clone_req_i.valid, mode_commit_i.valid, rate_commit_i.valid, slot_req_i.valid}),
      .ready_i ({clone_ready_o, mode_commit_ready_o, rate_commit_ready_o, slot_req_ready_o}),
      .answer_i({clone_rsp_o.done, mode_commit_rsp_o.valid, rate_commit_rsp_o.valid,
                 slot_rsp_o.valid}),
      .host_commit_i((slot_req_i.op == SLOT_OP_COMMIT_RATE) || (slot_req_i.op == SLOT_OP_COMMIT_MODE))
  );

  bind lmk_cgen lmk_cgen_check u_cgen_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid),
      .gnt_i      (gnt_o),
      .rsp_valid_i({rsp_o[12].valid, rsp_o[11].valid, rsp_o[10].valid, rsp_o[9].valid,
                    rsp_o[8].valid, rsp_o[7].valid, rsp_o[6].valid, rsp_o[5].valid,
                    rsp_o[4].valid, rsp_o[3].valid, rsp_o[2].valid, rsp_o[1].valid,
                    rsp_o[0].valid})
  );

endmodule
