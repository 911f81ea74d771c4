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
  logic                  intake_drop;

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
      .drop_o(intake_drop),
      .drop_type_o(),
      .next_seq_o(next_seq)
  );

  // The FIFO is the flop model of the two-port RAM wrapper, kept here so that the lemmas can name
  // its rows.
  logic [ROWS-1:0][ROW_W-1:0] fifo_q;
  logic [ROW_W-1:0]           fifo_rdata_q;

  always_ff @(posedge clk_i) begin
    if (ram_we) begin
      fifo_q[ram_waddr] <= ram_wdata;
    end
    if (ram_re) begin
      fifo_rdata_q <= fifo_q[ram_raddr];
    end
  end

  assign ram_rdata = fifo_rdata_q;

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

  // The top drives BREADY from the reset synchronizer that releases this unit
  assign bready = rst_ni;

  // HOST MODEL
  // Bursts whose address and whose last beat the host has taken, less the responses given.
  logic [3:0] address_ahead_q;
  logic [3:0] last_ahead_q;
  logic       b_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_ahead_q <= '0;
      last_ahead_q    <= '0;
      b_wait_q        <= 1'b0;
    end else begin
      address_ahead_q <= address_ahead_q + 4'(awvalid && m_axi_awready_i)
                       - 4'(m_axi_bvalid_i && bready);
      last_ahead_q    <= last_ahead_q + 4'(wvalid && m_axi_wready_i && wlast)
                       - 4'(m_axi_bvalid_i && bready);
      b_wait_q        <= m_axi_bvalid_i && !bready;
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
      assume (!m_axi_bvalid_i || ((address_ahead_q != '0) && (last_ahead_q != '0)));
      assume (!b_wait_q || m_axi_bvalid_i);
      assume (m_axi_bid_i == '0);
      assume (m_axi_bresp_i != RESP_EXOKAY);
    end
  end

  // The rotation pointer names one of the other sources, and one source at most is granted.
  `LMK_PROVE(p_lemma_turn, (u_intake.source_turn_q != '0) && (u_intake.source_turn_q <= 3'd4)
             && ((u_intake.grant_q & (u_intake.grant_q - 1'b1)) == '0)
             && !(u_intake.row0_q && (u_intake.grant_q != '0)), clk_i, rst_ni)

  // The error record carries the sample counter of its intake cycle
  logic error_taken_q;
  logic [47:0] error_time_q;

  always_ff @(posedge clk_i) begin
    error_taken_q <= rst_ni && u_intake.take_error && (u_intake.count_q != 2'(FIFO_RECORDS));
    error_time_q  <= sample_count_i[47:0];
    if (rst_ni && error_taken_q) begin
      p_error_time: assert (u_intake.stage_q.sample_time == error_time_q);
      p_error_kind: assert (u_intake.stage_q.kind == REC_ERROR);
    end
  end

  // CHECKS
  lmk_rec_check #(
      .RECORDS(FIFO_RECORDS)
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .next_seq_i(next_seq),
      .drop_i(intake_drop),
      .offer_i({acq_valid_i, sync_valid_i, tbase_valid_i, dump.valid}),
      .taken_i({acq_ready, sync_ready, tbase_ready, dump_ready}),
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

  // INDUCTION LEMMAS
  // Rows and records are counted by the intake, by the writer's read side and by the ledger of the
  // check, and the three counts agree. Row 0 of every record that the ledger holds is still in the
  // FIFO, and the row buffer, the read in flight and the W register hold copies of what the write
  // channel takes next. Only the sequence field (bits 63 to 32 of row 0) is followed.
  localparam int unsigned SEQ_LSB = 32;

  logic                  awake_q;  // a cycle has passed since reset
  logic                  emitting;  // beats 1 to 7 of a record are due on the W channel
  logic                  staging;  // the beats taken into the W register belong to that record
  logic [ROW_ADDR_W-1:0] consumed_row;  // the row that the W register takes its next beat from
  logic [           2:0] committed;  // records whose rows the writer may read, not yet freed
  logic [ROW_ADDR_W-1:0] committed_rows;
  logic [           1:0] ledger_live;
  logic [           1:0] fifo_holds_ledger;
  logic                  buffer_holds_rows;
  logic                  read_holds_row;
  logic                  register_holds_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  function automatic logic [31:0] sequence_of(input logic [ROW_W-1:0] row);
    return row[SEQ_LSB+:32];
  endfunction

  assign emitting       = u_writer.beat_q != '0;
  assign staging        = emitting && (u_writer.stage_beat_q != '0);
  assign consumed_row   = u_writer.read_row_q - ROW_ADDR_W'(u_writer.read_inflight_q)
                        - ROW_ADDR_W'(u_writer.buffer_count_q);
  assign committed      = 3'(u_intake.count_q) - 3'(u_intake.row0_q) - 3'(u_intake.row1_q);
  assign committed_rows = u_intake.write_row_q - ROW_ADDR_W'(u_intake.row1_q);

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      ledger_live[slot] = (u_check.ledger_count_q == 2'd2)
          || ((u_check.ledger_count_q == 2'd1) && (u_check.ledger_head_q == 1'(slot)));
      fifo_holds_ledger[slot] = !ledger_live[slot]
          || (sequence_of(fifo_q[2*slot]) == u_check.ledger_q[slot]);
    end
  end

  assign buffer_holds_rows = ((u_writer.buffer_count_q == '0)
      || (sequence_of(u_writer.row_buffer_q[u_writer.buffer_head_q])
          == sequence_of(fifo_q[consumed_row])))
      && ((u_writer.buffer_count_q != 2'd2)
      || (sequence_of(u_writer.row_buffer_q[!u_writer.buffer_head_q])
          == sequence_of(fifo_q[consumed_row+1'b1])));
  assign read_holds_row = !u_writer.read_inflight_q
      || (sequence_of(fifo_rdata_q)
          == sequence_of(fifo_q[consumed_row+ROW_ADDR_W'(u_writer.buffer_count_q)]));
  assign register_holds_head = !u_writer.wvalid_q || emitting
      || ((u_check.ledger_count_q != '0)
          && (u_writer.wdata_q[63:32] == u_check.ledger_q[u_check.ledger_head_q]));

  // intake
  `LMK_PROVE(p_lemma_rows_apart, !(u_intake.row0_q && u_intake.row1_q), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_count, u_intake.count_q <= 2'(FIFO_RECORDS), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_write_row, u_intake.write_row_q[0] == u_intake.row1_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_stored, u_check.stored == u_intake.row0_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_numbered, (next_seq == u_check.numbered_q)
             || (next_seq == u_check.numbered_q + 1'b1), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_stage, !u_intake.row0_q
             || (u_intake.stage_q.seq_number == u_check.numbered_q), clk_i, rst_ni)

  // ledger
  `LMK_PROVE(p_lemma_ledger_count, 3'(u_check.ledger_count_q)
             == 3'(u_intake.count_q) - 3'(u_intake.row0_q) - 3'(emitting), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_ledger_tail, u_check.ledger_tail_q
             == (u_intake.write_row_q[1] ^ u_intake.row1_q), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_ledger_ring, u_check.ledger_tail_q
             == (u_check.ledger_head_q ^ u_check.ledger_count_q[0]), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_fifo_holds_ledger, &fifo_holds_ledger, clk_i, rst_ni)

  // writer read side and W register
  `LMK_PROVE(p_lemma_ready, u_writer.ready_q == awake_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_beat, u_check.beat_q == u_writer.beat_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_stage_beat, u_writer.stage_beat_q
             == u_writer.beat_q + 3'(u_writer.wvalid_q), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_last, !u_writer.wvalid_q
             || (u_writer.wlast_q == (u_writer.beat_q == 3'd7)), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_unread, (u_writer.unread_rows_q <= 3'(ROWS))
             && (u_writer.read_row_q + ROW_ADDR_W'(u_writer.unread_rows_q) == committed_rows),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_rows, 4'(u_writer.unread_rows_q) + 4'(u_writer.read_inflight_q)
             + 4'(u_writer.buffer_count_q) + 4'(u_writer.stage_beat_q[2])
             + ((emitting && (u_writer.stage_beat_q == '0)) ? 4'd2 : 4'd0) == {committed, 1'b0},
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_consumed, consumed_row
             == {u_check.ledger_head_q ^ staging, u_writer.stage_beat_q[2]}, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_row_open, (u_writer.stage_beat_q[1:0] == '0)
             || (u_writer.buffer_count_q != '0), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_buffer, (2'(u_writer.read_inflight_q) + u_writer.buffer_count_q <= 2'd2)
             && (u_writer.buffer_tail_q
                 == (u_writer.buffer_head_q ^ u_writer.buffer_count_q[0])), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_buffer_rows, buffer_holds_rows, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_read_row, read_holds_row, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_register, register_holds_head, clk_i, rst_ni)

  // ring
  `LMK_PROVE(p_lemma_address_ahead, 4'(u_writer.outstanding_q)
             == address_ahead_q + 4'(u_writer.awvalid_q), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_last_ahead, 4'(u_writer.outstanding_q)
             == last_ahead_q + 4'(u_writer.data_due_q), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_stage_due, u_writer.stage_due_q
             == u_writer.data_due_q - 3'(u_writer.wvalid_q && u_writer.wlast_q), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_flight, u_check.in_flight == 4'(u_writer.outstanding_q), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_indexes, (u_writer.issue_index_q < size_i) && (u_writer.write_index_q < size_i)
             && (u_check.issue_q < size_i), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_open, !u_check.aw_open_q || u_writer.awvalid_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_restart, u_check.restart_q == u_writer.restart_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_issue, u_writer.issue_index_q
             == (u_check.aw_start ? u_check.issue_next : u_check.issue_q), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_outstanding, (u_writer.outstanding_q <= 3'd4) && (address_ahead_q <= 4'd4)
             && (last_ahead_q <= 4'd4) && (u_writer.data_due_q <= u_writer.outstanding_q)
             && (!u_writer.wvalid_q || (u_writer.data_due_q != '0)), clk_i, rst_ni)

endmodule
