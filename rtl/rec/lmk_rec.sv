// Record unit: intake, SRAM record FIFO, host ring writer and drop counters.
module lmk_rec
  import lmk_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_cfg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  dump_t                    dump_i,
    output logic                     dump_ready_o,
    input  rec_t                     tbase_rec_i,
    input  logic                     tbase_valid_i,
    output logic                     tbase_ready_o,
    input  rec_t                     sync_rec_i,
    input  logic                     sync_valid_i,
    output logic                     sync_ready_o,
    input  rec_t                     acq_rec_i,
    input  logic                     acq_valid_i,
    output logic                     acq_ready_o,
    input  logic        [TIME_W-1:0] sample_count_i,
    input  logic        [       8:0] error_i,
    input  rec_cfg_t                 cfg_i,
    output rec_status_t              status_o,

    output logic        m_axi_awvalid_o,
    input  logic        m_axi_awready_i,
    output logic [ 3:0] m_axi_awid_o,
    output logic [31:0] m_axi_awaddr_o,
    output logic [ 7:0] m_axi_awlen_o,
    output logic [ 2:0] m_axi_awsize_o,
    output logic [ 1:0] m_axi_awburst_o,
    output logic [ 3:0] m_axi_awcache_o,
    output logic [ 2:0] m_axi_awprot_o,
    output logic        m_axi_wvalid_o,
    input  logic        m_axi_wready_i,
    output logic [63:0] m_axi_wdata_o,
    output logic [ 7:0] m_axi_wstrb_o,
    output logic        m_axi_wlast_o,
    input  logic        m_axi_bvalid_i,
    input  logic [ 3:0] m_axi_bid_i,
    input  logic [ 1:0] m_axi_bresp_i,

    output logic rec_irq_o,
    output logic axi_error_o,
    output logic drop_o
);

  `include "lmk_assert.svh"

  localparam int unsigned FIFO_RECORDS = 128;
  localparam int unsigned ROW_W = 256;
  localparam int unsigned ROWS = 2 * FIFO_RECORDS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned BACKLOG_W = 4;

  logic                  commit;
  logic                  free;
  logic                  ram_we;
  logic [ROW_ADDR_W-1:0] ram_waddr;
  logic [     ROW_W-1:0] ram_wdata;
  logic                  ram_re;
  logic [ROW_ADDR_W-1:0] ram_raddr;
  logic [     ROW_W-1:0] ram_rdata;
  logic                  intake_drop;
  rec_type_e             intake_drop_type;
  logic                  writer_drop;
  rec_type_e             writer_drop_type;
  logic [          31:0] next_seq;
  logic [          15:0] wr_index;
  logic                  stopped;
  logic                  idle;
  logic                  irq_pending;

  // INTAKE
  lmk_rec_intake #(
      .FIFO_RECORDS(FIFO_RECORDS),
      .ROW_W(ROW_W)
  ) u_intake (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dump_i(dump_i),
      .dump_ready_o(dump_ready_o),
      .tbase_rec_i(tbase_rec_i),
      .tbase_valid_i(tbase_valid_i),
      .tbase_ready_o(tbase_ready_o),
      .sync_rec_i(sync_rec_i),
      .sync_valid_i(sync_valid_i),
      .sync_ready_o(sync_ready_o),
      .acq_rec_i(acq_rec_i),
      .acq_valid_i(acq_valid_i),
      .acq_ready_o(acq_ready_o),
      .sample_count_i(sample_count_i),
      .error_i(error_i),
      .free_i(free),
      .commit_o(commit),
      .ram_we_o(ram_we),
      .ram_waddr_o(ram_waddr),
      .ram_wdata_o(ram_wdata),
      .drop_o(intake_drop),
      .drop_type_o(intake_drop_type),
      .next_seq_o(next_seq)
  );

  // RECORD FIFO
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

  // WRITER
  lmk_rec_writer #(
      .FIFO_RECORDS(FIFO_RECORDS),
      .ROW_W(ROW_W)
  ) u_writer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .commit_i(commit),
      .free_o(free),
      .ram_re_o(ram_re),
      .ram_raddr_o(ram_raddr),
      .ram_rdata_i(ram_rdata),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .wr_index_o(wr_index),
      .stopped_o(stopped),
      .idle_o(idle),
      .irq_pending_o(irq_pending),
      .rec_irq_o(rec_irq_o),
      .axi_error_o(axi_error_o),
      .drop_o(writer_drop),
      .drop_type_o(writer_drop_type)
  );

  // DROP COUNTERS
  // The counts one and two up are formed ahead, and the drops of the cycle only pick one, because
  // a drop at the writer follows the response inputs late in the cycle.
  logic [REC_TYPES-1:0][15:0] drops_q;
  logic [BACKLOG_W-1:0]       backlog_q;
  logic [BACKLOG_W-1:0]       backlog_sum;
  logic                       drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q <= '0;
    end else begin
      for (int unsigned kind = 0; kind < REC_TYPES; kind++) begin
        logic [16:0] sum;
        logic [15:0] one_up;
        logic [15:0] two_up;
        logic        intake_hit;
        logic        writer_hit;
        sum = 17'(drops_q[kind]) + 17'd1;
        one_up = sum[16] ? 16'hFFFF : sum[15:0];
        sum = 17'(one_up) + 17'd1;
        two_up = sum[16] ? 16'hFFFF : sum[15:0];
        intake_hit = intake_drop && (intake_drop_type == rec_type_e'(kind));
        writer_hit = writer_drop && (writer_drop_type == rec_type_e'(kind));
        if (intake_hit && writer_hit) begin
          drops_q[kind] <= two_up;
        end else if (intake_hit || writer_hit) begin
          drops_q[kind] <= one_up;
        end
      end
    end
  end

  // Two drops in one cycle leave a backlog, so drop_o keeps one pulse per record.
  assign backlog_sum = backlog_q + BACKLOG_W'(intake_drop) + BACKLOG_W'(writer_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
      drop_q <= 1'b0;
    end else begin
      drop_q <= backlog_sum != '0;
      backlog_q <= (backlog_sum != '0) ? backlog_sum - 1'b1 : '0;
    end
  end

  assign drop_o = drop_q;

  // STATUS
  always_comb begin
    status_o = '0;
    status_o.wr_index = wr_index;
    status_o.stopped = stopped;
    status_o.idle = idle;
    status_o.drops = drops_q;
    status_o.next_seq = next_seq;
    status_o.irq = irq_pending;
  end

  // ASSERTIONS
  `LMK_ASSERT(a_backlog_bound, backlog_q != '1, clk_i, rst_ni)
  `LMK_ASSERT(a_intake_drop_type, !intake_drop || (int'(intake_drop_type) < REC_TYPES), clk_i,
              rst_ni)
  `LMK_ASSERT(a_writer_drop_type, !writer_drop || (int'(writer_drop_type) < REC_TYPES), clk_i,
              rst_ni)
  `LMK_ASSERT_KNOWN(a_drop_known, drop_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_irq_known, rec_irq_o, clk_i, rst_ni)
  `LMK_COVER(c_double_drop, intake_drop && writer_drop, clk_i, rst_ni)

endmodule
