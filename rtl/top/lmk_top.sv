// Limerick-GNSS baseband top level.
module lmk_top
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_cfg_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // FRONT ENDS
  input  logic [NUM_ANT-1:0]               fe_valid_i,
  input  logic [NUM_ANT-1:0][FE_W-1:0]     fe_i_i,
  input  logic [NUM_ANT-1:0][FE_W-1:0]     fe_q_i,
  output logic [NUM_ANT-1:0][GAIN_W-1:0]   fe_gain_o,

  // REGISTER SLAVE
  input  logic                             s_axil_awvalid_i,
  output logic                             s_axil_awready_o,
  input  logic [15:0]                      s_axil_awaddr_i,
  input  logic [2:0]                       s_axil_awprot_i,
  input  logic                             s_axil_wvalid_i,
  output logic                             s_axil_wready_o,
  input  logic [31:0]                      s_axil_wdata_i,
  input  logic [3:0]                       s_axil_wstrb_i,
  output logic                             s_axil_bvalid_o,
  input  logic                             s_axil_bready_i,
  output logic [1:0]                       s_axil_bresp_o,
  input  logic                             s_axil_arvalid_i,
  output logic                             s_axil_arready_o,
  input  logic [15:0]                      s_axil_araddr_i,
  input  logic [2:0]                       s_axil_arprot_i,
  output logic                             s_axil_rvalid_o,
  input  logic                             s_axil_rready_i,
  output logic [31:0]                      s_axil_rdata_o,
  output logic [1:0]                       s_axil_rresp_o,

  // RECORD MASTER
  output logic                             m_axi_awvalid_o,
  input  logic                             m_axi_awready_i,
  output logic [3:0]                       m_axi_awid_o,
  output logic [31:0]                      m_axi_awaddr_o,
  output logic [7:0]                       m_axi_awlen_o,
  output logic [2:0]                       m_axi_awsize_o,
  output logic [1:0]                       m_axi_awburst_o,
  output logic [3:0]                       m_axi_awcache_o,
  output logic [2:0]                       m_axi_awprot_o,
  output logic                             m_axi_wvalid_o,
  input  logic                             m_axi_wready_i,
  output logic [63:0]                      m_axi_wdata_o,
  output logic [7:0]                       m_axi_wstrb_o,
  output logic                             m_axi_wlast_o,
  input  logic                             m_axi_bvalid_i,
  output logic                             m_axi_bready_o,
  input  logic [3:0]                       m_axi_bid_i,
  input  logic [1:0]                       m_axi_bresp_i,

  // AIDING STREAM
  input  logic                             s_axis_aid_tvalid_i,
  output logic                             s_axis_aid_tready_o,
  input  logic [63:0]                      s_axis_aid_tdata_i,
  input  logic                             s_axis_aid_tlast_i,

  // INTERRUPTS AND TIME
  output logic [NUM_IRQ-1:0]               irq_o,
  output logic                             pps_o,
  input  logic [NUM_EVENT-1:0]             event_i
);

  `include "lmk_assert.svh"

  // RESET
  logic rst_n;

  lmk_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // BREADY leaves the last flop of the reset synchronizer, so it is high from the first cycle
  // after reset. A flop in the record unit is held in reset on that edge and would rise late.
  assign m_axi_bready_o = rst_n;

  // CONFIGURATION AND STATUS
  fe_cfg_t                       fe_cfg;
  dfe_cfg_t      [NUM_ANT-1:0]   dfe_cfg;
  dfe_status_t   [NUM_ANT-1:0]   dfe_status;
  sched_cfg_t                    sched_cfg;
  sched_status_t                 sched_status;
  tbase_cfg_t                    tbase_cfg;
  tbase_status_t                 tbase_status;
  rec_cfg_t                      rec_cfg;
  rec_status_t                   rec_status;
  slot_req_t                     slot_req;
  logic                          slot_req_ready;
  slot_rsp_t                     slot_rsp;
  slot_status_t  [NUM_SLOT-1:0]  slot_status;
  slot_clear_t                   slot_clear;
  logic                          init_done;

  // SAMPLE PATH
  logic                          master_strobe;
  sched_time_t                   sched_time;
  round_ahead_t                  round_ahead;
  ring_bus_t     [NUM_RING-1:0]  ring_bus;
  logic          [NUM_ANT-1:0]   gps_done;
  logic          [NUM_ANT-1:0]   glo_done;
  logic [NUM_ANT-1:0][BLOCK_W-1:0] gps_newest;
  logic [NUM_ANT-1:0][BLOCK_W-1:0] glo_newest;

  // FRONT-END PIN REGISTER
  // Every unit sees the pins one cycle late. The master is picked at the pins, so the strobe
  // leaves a register with nothing behind it.
  logic       [NUM_ANT-1:0] fe_valid_q;
  fe_sample_t [NUM_ANT-1:0] fe_sample_q;
  logic                     master_strobe_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_q      <= '0;
      fe_sample_q     <= '0;
      master_strobe_q <= 1'b0;
    end else begin
      fe_valid_q      <= fe_valid_i;
      master_strobe_q <= fe_valid_i[fe_cfg.master];
      for (int a = 0; a < NUM_ANT; a++) begin
        fe_sample_q[a].i <= fe_i_i[a];
        fe_sample_q[a].q <= fe_q_i[a];
      end
    end
  end

  assign master_strobe = master_strobe_q;

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_dfe
    lmk_dfe u_dfe (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .strobe_i            (master_strobe),
      .valid_i             (fe_valid_q[a]),
      .enable_i            (fe_cfg.ant_enable[a]),
      .sample_i            (fe_sample_q[a]),
      .cfg_i               (dfe_cfg[a]),
      .strobe_error_clear_i(fe_cfg.strobe_error_clear[a]),
      .status_o            (dfe_status[a]),
      .gain_o              (fe_gain_o[a]),
      .time_i              (sched_time),
      .round_ahead_i       (round_ahead),
      .gps_bus_o           (ring_bus[2*a+BAND_GPS]),
      .glo_bus_o           (ring_bus[2*a+BAND_GLO]),
      .gps_done_o          (gps_done[a]),
      .glo_done_o          (glo_done[a]),
      .gps_newest_o        (gps_newest[a]),
      .glo_newest_o        (glo_newest[a])
    );
  end

  // SCHEDULER
  ctx_load_t   [NUM_ENGINE-1:0] ctx_load;
  ctx_store_t  [NUM_ENGINE-1:0] ctx_store;
  logic                         overrun;
  logic                         double_error;
  logic                         late_update;
  logic                         slot_stop;
  logic        [NUM_SLOT-1:0]   slot_running;
  logic        [NUM_SLOT-1:0]   slot_rate_hw;

  rate_commit_t  rate_commit;
  logic          rate_commit_ready;
  commit_rsp_t   rate_commit_rsp;
  mode_commit_t  mode_commit;
  logic          mode_commit_ready;
  commit_rsp_t   mode_commit_rsp;
  logic          commit_refused;
  clone_req_t    clone_req;
  clone_status_t clone_status;
  clone_event_t  clone_event;
  logic          clone_end;
  logic          sched_init_done;

  lmk_sched u_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .glo_done_i      (glo_done[0]),
    .gps_newest_i    (gps_newest[0]),
    .glo_newest_i    (glo_newest[0]),
    .time_o          (sched_time),
    .round_ahead_o   (round_ahead),
    .load_o          (ctx_load),
    .store_i         (ctx_store),
    .slot_req_i      (slot_req),
    .slot_req_ready_o(slot_req_ready),
    .slot_rsp_o      (slot_rsp),
    .slot_status_o   (slot_status),
    .slot_clear_i    (slot_clear),
    .cfg_i           (sched_cfg),
    .status_o        (sched_status),
    .init_done_o     (sched_init_done),
    .overrun_o       (overrun),
    .double_error_o  (double_error),
    .late_o          (late_update),
    .slot_stop_o     (slot_stop),
    .slot_running_o  (slot_running),
    .slot_rate_hw_o  (slot_rate_hw),
    .rate_commit_i      (rate_commit),
    .rate_commit_ready_o(rate_commit_ready),
    .rate_commit_rsp_o  (rate_commit_rsp),
    .mode_commit_i      (mode_commit),
    .mode_commit_ready_o(mode_commit_ready),
    .mode_commit_rsp_o  (mode_commit_rsp),
    .commit_refused_o   (commit_refused),
    .clone_i            (clone_req),
    .clone_status_o     (clone_status),
    .clone_event_o      (clone_event),
    .clone_end_o        (clone_end)
  );

  // CODE GENERATOR
  cgen_req_t [CGEN_REQ-1:0] cgen_req;
  logic      [CGEN_REQ-1:0] cgen_gnt;
  cgen_rsp_t [CGEN_REQ-1:0] cgen_rsp;

  lmk_cgen u_cgen (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .req_i (cgen_req),
    .gnt_o (cgen_gnt),
    .rsp_o (cgen_rsp)
  );

  // CORRELATOR ENGINES
  logic [TIME_W-1:0]          sample_count;
  tic_t                       tic;
  dump_t  [NUM_ENGINE-1:0]    engine_dump;
  logic   [NUM_ENGINE-1:0]    engine_dump_ready;
  latch_t [NUM_ENGINE-1:0]    engine_latch;
  logic   [NUM_ENGINE-1:0]    engine_latch_ready;

  for (genvar e = 0; e < NUM_ENGINE; e++) begin : g_engine
    lmk_corr #(
      .ENGINE(e)
    ) u_corr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .time_i        (sched_time),
      .bus_i         (ring_bus),
      .sample_count_i(sample_count),
      .load_i        (ctx_load[e]),
      .store_o       (ctx_store[e]),
      .cgen_req_o    (cgen_req[e]),
      .cgen_gnt_i    (cgen_gnt[e]),
      .cgen_rsp_i    (cgen_rsp[e]),
      .tic_i         (tic),
      .dump_o        (engine_dump[e]),
      .dump_ready_i  (engine_dump_ready[e]),
      .latch_o       (engine_latch[e]),
      .latch_ready_i (engine_latch_ready[e])
    );
  end

  // DUMP AND LATCH BUSES
  dump_t  dump_bus;
  logic   dump_bus_ready;
  latch_t latch_bus;
  logic   latch_bus_ready;

  lmk_hold_arb #(
    .item_t(dump_t)
  ) u_dump_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .item_i (engine_dump),
    .ready_o(engine_dump_ready),
    .item_o (dump_bus),
    .ready_i(dump_bus_ready)
  );

  lmk_hold_arb #(
    .item_t(latch_t)
  ) u_latch_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .item_i (engine_latch),
    .ready_o(engine_latch_ready),
    .item_o (latch_bus),
    .ready_i(latch_bus_ready)
  );

  // INERTIAL AIDING
  aid_cfg_t                                 aid_cfg;
  aid_status_t                              aid_status;
  aid_clear_t                               aid_clear;
  aid_wr_t                                  aid_wr;
  logic                                     aid_wr_ready;
  logic        [NUM_SLOT-1:0][AID_GEN_W-1:0] aid_gen;
  logic                                     aid_drop;
  logic                                     aid_stale;

  // LOOPS AND BIT SYNCHRONIZATION
  logic       dump_take;
  loop_cfg_t  loop_cfg;
  bsync_cfg_t bsync_cfg;
  unit_req_t  loop_req;
  logic       loop_req_ready;
  unit_rsp_t  loop_rsp;
  unit_req_t  bsync_req;
  logic       bsync_req_ready;
  unit_rsp_t  bsync_rsp;
  logic       loop_init_done;
  logic       lock_lost;
  logic [NUM_SLOT-1:0] slot_lock;  // phase lock of each slot, for the attitude unit
  logic       loop_overflow;
  rec_t       sync_rec;
  logic       sync_rec_valid;
  logic       sync_rec_ready;
  logic       bsync_init_done;
  logic       sync_found;

  assign dump_take = dump_bus.valid & dump_bus_ready;

  lmk_loop u_loop (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .dump_i         (dump_bus),
    .dump_take_i    (dump_take),
    .clone_i        (clone_event),
    .cfg_i          (loop_cfg),
    .commit_o       (rate_commit),
    .commit_ready_i (rate_commit_ready),
    .commit_rsp_i   (rate_commit_rsp),
    .reg_req_i      (loop_req),
    .reg_req_ready_o(loop_req_ready),
    .reg_rsp_o      (loop_rsp),
    .init_done_o    (loop_init_done),
    .lock_lost_o    (lock_lost),
    .slot_lock_o    (slot_lock),
    .overflow_o     (loop_overflow),
    .aid_wr_i       (aid_wr),
    .aid_wr_ready_o (aid_wr_ready),
    .aid_gen_i      (aid_gen),
    .aid_cfg_i      (aid_cfg),
    .aid_stale_o    (aid_stale)
  );

  lmk_bsync u_bsync (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .dump_i         (dump_bus),
    .dump_take_i    (dump_take),
    .cfg_i          (bsync_cfg),
    .commit_o       (mode_commit),
    .commit_ready_i (mode_commit_ready),
    .commit_rsp_i   (mode_commit_rsp),
    .rec_o          (sync_rec),
    .rec_valid_o    (sync_rec_valid),
    .rec_ready_i    (sync_rec_ready),
    .reg_req_i      (bsync_req),
    .reg_req_ready_o(bsync_req_ready),
    .reg_rsp_o      (bsync_rsp),
    .init_done_o    (bsync_init_done),
    .sync_o         (sync_found)
  );

  assign init_done = sched_init_done & loop_init_done & bsync_init_done;

  // INERTIAL AIDING INTAKE
  lmk_aid u_aid (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .s_axis_aid_tvalid_i(s_axis_aid_tvalid_i),
    .s_axis_aid_tready_o(s_axis_aid_tready_o),
    .s_axis_aid_tdata_i (s_axis_aid_tdata_i),
    .s_axis_aid_tlast_i (s_axis_aid_tlast_i),
    .slot_status_i      (slot_status),
    .slot_rate_hw_i     (slot_rate_hw),
    .init_done_i        (loop_init_done),
    .wr_o               (aid_wr),
    .wr_ready_i         (aid_wr_ready),
    .gen_o              (aid_gen),
    .clear_i            (aid_clear),
    .status_o           (aid_status),
    .drop_o             (aid_drop)
  );

  // SNAPSHOT AND SEARCH
  snap_cfg_t             snap_cfg;
  snap_status_t          snap_status;
  logic                  snap_done;
  logic                  snap_busy;
  acq_cfg_t              acq_cfg;
  acq_status_t           acq_status;
  logic                  acq_done;
  logic                  acq_busy;
  logic                  snap_rd_req;
  logic [SNAP_ADDR_W-1:0] snap_rd_addr;
  logic [63:0]           snap_rd_data;
  rec_t                  acq_rec;
  logic                  acq_rec_valid;
  logic                  acq_rec_ready;

  lmk_snap u_snap (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .time_i    (sched_time),
    .bus_i     (ring_bus),
    .cfg_i     (snap_cfg),
    .status_o  (snap_status),
    .done_o    (snap_done),
    .busy_o    (snap_busy),
    .acq_busy_i(acq_busy),
    .rd_req_i  (snap_rd_req),
    .rd_addr_i (snap_rd_addr),
    .rd_data_o (snap_rd_data)
  );

  lmk_acq u_acq (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .cfg_i        (acq_cfg),
    .snap_cfg_i   (snap_cfg),
    .snap_status_i(snap_status),
    .status_o     (acq_status),
    .done_o       (acq_done),
    .busy_o       (acq_busy),
    .snap_busy_i  (snap_busy),
    .rd_req_o     (snap_rd_req),
    .rd_addr_o    (snap_rd_addr),
    .rd_data_i    (snap_rd_data),
    .cgen_req_o   (cgen_req[CGEN_ACQ_PORT]),
    .cgen_gnt_i   (cgen_gnt[CGEN_ACQ_PORT]),
    .cgen_rsp_i   (cgen_rsp[CGEN_ACQ_PORT]),
    .rec_o        (acq_rec),
    .rec_valid_o  (acq_rec_valid),
    .rec_ready_i  (acq_rec_ready)
  );

  // TIMEBASE
  rec_t tbase_rec;
  logic tbase_rec_valid;
  logic tbase_rec_ready;
  logic tic_closed;
  logic tic_skipped;
  logic event_tagged;
  logic event_missed;
  rec_t diff_rec;
  logic diff_rec_valid;
  logic diff_rec_ready;
  logic att_busy;

  lmk_tbase u_tbase (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .strobe_i      (master_strobe),
    .cfg_i         (tbase_cfg),
    .status_o      (tbase_status),
    .event_i       (event_i),
    .pps_o         (pps_o),
    .sample_count_o(sample_count),
    .tic_o         (tic),
    .latch_i       (latch_bus),
    .latch_ready_o (latch_bus_ready),
    .slot_running_i(slot_running),
    .rec_o         (tbase_rec),
    .rec_valid_o   (tbase_rec_valid),
    .rec_ready_i   (tbase_rec_ready),
    .diff_rec_i    (diff_rec),
    .diff_valid_i  (diff_rec_valid),
    .diff_ready_o  (diff_rec_ready),
    .att_busy_i    (att_busy),
    .tic_closed_o  (tic_closed),
    .tic_skipped_o (tic_skipped),
    .event_o       (event_tagged),
    .event_missed_o(event_missed)
  );

  // ATTITUDE DIFFERENCES
  unit_req_t att_req;
  logic      att_req_ready;
  unit_rsp_t att_rsp;

  lmk_att u_att (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .tic_i        (tic),
    .tic_closed_i (tic_closed),
    .latch_i      (latch_bus),
    .latch_ready_i(latch_bus_ready),
    .dump_i       (dump_bus),
    .dump_ready_i (dump_bus_ready),
    .slot_lock_i  (slot_lock),
    .req_i        (att_req),
    .req_ready_o  (att_req_ready),
    .rsp_o        (att_rsp),
    .rec_o        (diff_rec),
    .rec_valid_o  (diff_rec_valid),
    .rec_ready_i  (diff_rec_ready),
    .busy_o       (att_busy)
  );

  // STROBE ERROR EDGE
  logic strobe_error_q;
  logic strobe_error_any;
  logic strobe_error_rise;

  always_comb begin
    strobe_error_any = 1'b0;
    for (int a = 0; a < NUM_ANT; a++) begin
      strobe_error_any = strobe_error_any | dfe_status[a].strobe_error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      strobe_error_q <= 1'b0;
    end else begin
      strobe_error_q <= strobe_error_any;
    end
  end

  assign strobe_error_rise = strobe_error_any & ~strobe_error_q;

  // RECORDS
  logic [8:0] rec_error;
  logic       rec_irq;
  logic       axi_error;
  logic       rec_drop;

  always_comb begin
    rec_error = '0;
    rec_error[ERR_RING_OVERRUN - 1] = overrun;
    rec_error[ERR_STROBE - 1] = strobe_error_rise;
    rec_error[ERR_CTX_DOUBLE - 1] = double_error;
    rec_error[ERR_TIC_SKIPPED - 1] = tic_skipped;
    rec_error[ERR_EVENT_MISSED - 1] = event_missed;
    rec_error[ERR_LATE_UPDATE - 1] = late_update;
    rec_error[ERR_LOOP_OVERFLOW - 1] = loop_overflow;
    rec_error[ERR_COMMIT_REFUSED - 1] = commit_refused;
    rec_error[ERR_AID_DROP - 1] = aid_drop;
  end

  lmk_rec u_rec (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .dump_i         (dump_bus),
    .dump_ready_o   (dump_bus_ready),
    .tbase_rec_i    (tbase_rec),
    .tbase_valid_i  (tbase_rec_valid),
    .tbase_ready_o  (tbase_rec_ready),
    .error_i        (rec_error),
    .sync_rec_i     (sync_rec),
    .sync_valid_i   (sync_rec_valid),
    .sync_ready_o   (sync_rec_ready),
    .acq_rec_i      (acq_rec),
    .acq_valid_i    (acq_rec_valid),
    .acq_ready_o    (acq_rec_ready),
    .sample_count_i (sample_count),
    .cfg_i          (rec_cfg),
    .status_o       (rec_status),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awcache_o(m_axi_awcache_o),
    .m_axi_awprot_o (m_axi_awprot_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .rec_irq_o      (rec_irq),
    .axi_error_o    (axi_error),
    .drop_o         (rec_drop)
  );

  // REGISTERS AND INTERRUPTS
  logic [lmk_reg_pkg::IRQ_SOURCES-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    irq_set[0] = rec_irq;
    irq_set[1] = tic_closed;
    irq_set[2] = event_tagged;
    irq_set[3] = acq_done;
    irq_set[4] = late_update;
    irq_set[5] = slot_stop;
    irq_set[6] = lock_lost;
    irq_set[15] = snap_done;
    irq_set[16] = clone_end;
    irq_set[17] = sync_found;
    irq_set[19] = aid_stale;
    irq_set[9] = overrun;
    irq_set[10] = double_error;
    irq_set[11] = axi_error;
    irq_set[12] = rec_drop;
    irq_set[13] = tic_skipped;
    irq_set[14] = event_missed;
  end

  lmk_csr u_csr (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .init_done_i     (init_done),
    .fe_cfg_o        (fe_cfg),
    .dfe_cfg_o       (dfe_cfg),
    .dfe_status_i    (dfe_status),
    .sched_cfg_o     (sched_cfg),
    .sched_status_i  (sched_status),
    .slot_req_o      (slot_req),
    .slot_req_ready_i(slot_req_ready),
    .slot_rsp_i      (slot_rsp),
    .slot_status_i   (slot_status),
    .slot_clear_o    (slot_clear),
    .tbase_cfg_o     (tbase_cfg),
    .tbase_status_i  (tbase_status),
    .rec_cfg_o       (rec_cfg),
    .rec_status_i    (rec_status),
    .loop_cfg_o      (loop_cfg),
    .bsync_cfg_o     (bsync_cfg),
    .snap_cfg_o      (snap_cfg),
    .snap_status_i   (snap_status),
    .acq_cfg_o       (acq_cfg),
    .acq_status_i    (acq_status),
    .clone_o         (clone_req),
    .clone_status_i  (clone_status),
    .loop_req_o      (loop_req),
    .loop_req_ready_i(loop_req_ready),
    .loop_rsp_i      (loop_rsp),
    .bsync_req_o     (bsync_req),
    .bsync_req_ready_i(bsync_req_ready),
    .bsync_rsp_i     (bsync_rsp),
    .att_req_o       (att_req),
    .att_req_ready_i (att_req_ready),
    .att_rsp_i       (att_rsp),
    .aid_cfg_o       (aid_cfg),
    .aid_status_i    (aid_status),
    .aid_clear_o     (aid_clear),
    .irq_set_i       (irq_set),
    .irq_o           (irq_o)
  );

  // TOP-LEVEL CHECKS
  // Each DFE starts its bus a cycle ahead on its own done pulse, which must be that of DFE 0.
  `LMK_ASSERT(glo_done_alike_a, (glo_done == '0) || (glo_done == '1), clk_i, rst_n)
  `LMK_ASSERT_KNOWN(irq_known_a, irq_o, clk_i, rst_n)
  `LMK_ASSERT_KNOWN(pps_known_a, pps_o, clk_i, rst_n)
  `LMK_ASSERT_KNOWN(awvalid_known_a, m_axi_awvalid_o, clk_i, rst_n)
  `LMK_ASSERT_KNOWN(wvalid_known_a, m_axi_wvalid_o, clk_i, rst_n)
  `LMK_ASSERT(no_record_write_before_init_a, !init_done |-> !m_axi_awvalid_o, clk_i, rst_n)
  // The aiding intake advances a clone target's aiding generation on the edge after the event,
  // ahead of the loop's write of the target, only if the scheduler shows the target's new
  // generation in the cycle of the event.
  `LMK_ASSERT(clone_generation_shown_a, clone_event.valid |->
              (slot_status[clone_event.target].generation == clone_event.generation), clk_i, rst_n)

endmodule
