// Record unit at a two-record FIFO, with its host ring checked against the records specification.
module lmk_rec_formal
  import lmk_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_cfg_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              dump_valid_i,
    input dump_kind_e        dump_kind_i,
    input logic       [ 5:0] dump_slot_i,
    input rec_type_e         tbase_kind_i,
    input logic              tbase_valid_i,
    input logic              sync_valid_i,
    input logic              acq_valid_i,
    input logic       [63:0] sample_count_i,
    input logic       [ 7:0] error_i,
    input logic              enable_i,
    input logic              restart_i,
    input logic       [31:0] base_i,
    input logic       [15:0] size_i,
    input logic       [15:0] rd_index_i,
    input logic              m_axi_awready_i,
    input logic              m_axi_wready_i,
    input logic              m_axi_bvalid_i,
    input logic       [ 3:0] m_axi_bid_i,
    input logic       [ 1:0] m_axi_bresp_i
);

  `include "lmk_assert.svh"

  // lmk_rec fixes its FIFO at 128 records, so its three parts are wired here as lmk_rec wires them,
  // with the FIFO at two records. The drop counters of lmk_rec play no part in these properties.
  localparam int unsigned FIFO_RECORDS = 2;
  localparam int unsigned ROW_W = 256;
  localparam int unsigned ROWS = 2 * FIFO_RECORDS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned SIZE_MAX = 5;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  rec_cfg_t cfg;
  dump_t    dump;
  rec_t     tbase_rec;
  rec_t     sync_rec;
  rec_t     acq_rec;

  // Sources carry their type and slot only. The properties read the sequence number of beat 0,
  // and the other fields pass through the FIFO as data, so fixing them at zero only eases the solver.
  always_comb begin
    dump = '0;
    dump.valid = dump_valid_i;
    dump.kind = dump_kind_i;
    dump.slot = dump_slot_i;
    tbase_rec = '0;
    tbase_rec.kind = tbase_kind_i;
    tbase_rec.slot = REC_NO_SLOT;
    sync_rec = '0;
    sync_rec.kind = REC_SYMBOLS;
    acq_rec = '0;
    acq_rec.kind = REC_ACQ;
    acq_rec.slot = REC_NO_SLOT;
  end

  always_comb begin
    cfg = '0;
    cfg.enable = enable_i;
    cfg.restart = restart_i;
    cfg.base = base_i;
    cfg.size = size_i;
    cfg.rd_index = rd_index_i;
  end

  // UNIT
  logic                  dump_ready;
  logic                  tbase_ready;
  logic                  sync_ready;
  logic                  acq_ready;
  logic                  commit;
  logic                  free;
  logic                  ram_we;
  logic [ROW_ADDR_W-1:0] ram_waddr;
  logic [     ROW_W-1:0] ram_wdata;
  logic                  ram_re;
  logic [ROW_ADDR_W-1:0] ram_raddr;
  logic [     ROW_W-1:0] ram_rdata;
  logic [          31:0] next_seq;
  logic [          15:0] wr_index;
  logic                  stopped;

  logic                  awvalid;
  logic [          31:0] awaddr;
  logic                  wvalid;
  logic [          63:0] wdata;
  logic                  wlast;
  logic                  bready;

  lmk_rec_intake #(
      .FIFO_RECORDS(FIFO_RECORDS),
      .ROW_W(ROW_W)
  ) u_intake (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dump_i(dump),
      .dump_ready_o(dump_ready),
      .tbase_rec_i(tbase_rec),
      .tbase_valid_i(tbase_valid_i),
      .tbase_ready_o(tbase_ready),
      .sync_rec_i(sync_rec),
      .sync_valid_i(sync_valid_i),
      .sync_ready_o(sync_ready),
      .acq_rec_i(acq_rec),
      .acq_valid_i(acq_valid_i),
      .acq_ready_o(acq_ready),
      .sample_count_i(sample_count_i),
      .error_i(error_i),
      .free_i(free),
      .commit_o(commit),
      .ram_we_o(ram_we),
      .ram_waddr_o(ram_waddr),
      .ram_wdata_o(ram_wdata),
      .drop_o(),
      .drop_type_o(),
      .next_seq_o(next_seq)
  );

  lmk_ram_tp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_fifo (
      .clk_i(clk_i),
      .we_i(ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i(ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  lmk_rec_writer #(
      .FIFO_RECORDS(FIFO_RECORDS),
      .ROW_W(ROW_W)
  ) u_writer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .commit_i(commit),
      .free_o(free),
      .ram_re_o(ram_re),
      .ram_raddr_o(ram_raddr),
      .ram_rdata_i(ram_rdata),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o(),
      .m_axi_awaddr_o(awaddr),
      .m_axi_awlen_o(),
      .m_axi_awsize_o(),
      .m_axi_awburst_o(),
      .m_axi_awcache_o(),
      .m_axi_awprot_o(),
      .m_axi_wvalid_o(wvalid),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(wdata),
      .m_axi_wstrb_o(),
      .m_axi_wlast_o(wlast),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(bready),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .wr_index_o(wr_index),
      .stopped_o(stopped),
      .idle_o(),
      .irq_pending_o(),
      .rec_irq_o(),
      .axi_error_o(),
      .drop_o(),
      .drop_type_o()
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // HOST MODEL
  // Counts are wide enough for any depth the proofs reach.
  logic [7:0] aw_count_q;
  logic [7:0] last_count_q;
  logic [7:0] b_count_q;
  logic       b_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q   <= '0;
      last_count_q <= '0;
      b_count_q    <= '0;
      b_wait_q     <= 1'b0;
    end else begin
      aw_count_q   <= aw_count_q + 8'(awvalid && m_axi_awready_i);
      last_count_q <= last_count_q + 8'(wvalid && m_axi_wready_i && wlast);
      b_count_q    <= b_count_q + 8'(m_axi_bvalid_i && bready);
      b_wait_q     <= m_axi_bvalid_i && !bready;
    end
  end

  // CONFIGURATION MODEL
  logic [31:0] base_q;
  logic [15:0] size_q;

  always_ff @(posedge clk_i) begin
    base_q <= base_i;
    size_q <= size_i;
  end

  // SOURCE MODEL
  logic  dump_hold_q;
  dump_t dump_held_q;
  logic  tbase_hold_q;
  rec_t  tbase_held_q;
  logic  sync_hold_q;
  logic  acq_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_hold_q  <= 1'b0;
      dump_held_q  <= '0;
      tbase_hold_q <= 1'b0;
      tbase_held_q <= '0;
      sync_hold_q  <= 1'b0;
      acq_hold_q   <= 1'b0;
    end else begin
      dump_hold_q  <= dump.valid && !dump_ready;
      dump_held_q  <= dump;
      tbase_hold_q <= tbase_valid_i && !tbase_ready;
      tbase_held_q <= tbase_rec;
      sync_hold_q  <= sync_valid_i && !sync_ready;
      acq_hold_q   <= acq_valid_i && !acq_ready;
    end
  end

  // ASSUMPTIONS
  // Base and size are held, as the specification lets them change only around a restart.
  // A ring of two records wraps within the depth of the proof.
  always_comb begin
    assume (size_i >= 16'd2 && size_i <= 16'(SIZE_MAX));
    assume (rd_index_i < size_i);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume ((base_i == base_q) && (size_i == size_q));
      // sources hold valid and payload until ready
      assume (!dump_hold_q || (dump == dump_held_q));
      assume (!tbase_hold_q || (tbase_valid_i && (tbase_rec == tbase_held_q)));
      assume (!sync_hold_q || sync_valid_i);
      assume (!acq_hold_q || acq_valid_i);
      // a response follows the address and the last data beat of its burst
      assume (!m_axi_bvalid_i || ((aw_count_q > b_count_q) && (last_count_q > b_count_q)));
      assume (!b_wait_q || m_axi_bvalid_i);
      assume (m_axi_bid_i == '0);
      assume (m_axi_bresp_i != RESP_EXOKAY);
    end
  end

  // SOURCE WAIT
  // Records are taken one every two cycles, and the dump bus gets every other record at least.
  // A dump's ready follows its valid by at most five cycles, and any other source's by at most
  // thirteen, whatever the others offer and however full the FIFO is.
  localparam int unsigned DumpWaitMax = 5;
  localparam int unsigned WaitMax = 13;

  logic [3:0][3:0] wait_q;
  logic [3:0]      offer;
  logic [3:0]      taken;

  assign offer = {acq_valid_i, sync_valid_i, tbase_valid_i, dump.valid};
  assign taken = {acq_ready, sync_ready, tbase_ready, dump_ready};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int source = 0; source < 4; source++) begin
        wait_q[source] <= (offer[source] && !taken[source]) ? wait_q[source] + 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int source = 0; source < 4; source++) begin
        assert (wait_q[source] <= 4'((source == 0) ? DumpWaitMax : WaitMax));
      end
    end
  end

  // The error record carries the sample counter of its intake cycle
  logic error_taken_q;
  logic [47:0] error_time_q;

  always_ff @(posedge clk_i) begin
    error_taken_q <= rst_ni && u_intake.take_error && (u_intake.count_q != 2'(FIFO_RECORDS));
    error_time_q  <= sample_count_i[47:0];
    if (rst_ni && error_taken_q) begin
      assert (u_intake.stage_q.sample_time == error_time_q);
      assert (u_intake.stage_q.kind == REC_ERROR);
    end
  end

  // CHECKS
  lmk_rec_check u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .next_seq_i(next_seq),
      .wr_index_i(wr_index),
      .stopped_i(stopped),
      .awvalid_i(awvalid),
      .awready_i(m_axi_awready_i),
      .awaddr_i(awaddr),
      .wvalid_i(wvalid),
      .wready_i(m_axi_wready_i),
      .wdata_i(wdata),
      .wlast_i(wlast),
      .bvalid_i(m_axi_bvalid_i),
      .bready_i(bready),
      .bresp_i(m_axi_bresp_i)
  );

endmodule
