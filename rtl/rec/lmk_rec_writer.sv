// Host ring writer: FIFO read-out, AXI4 bursts, ring indexes, restart and coalescing.
module lmk_rec_writer
  import lmk_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_cfg_pkg::*;
#(
    parameter int unsigned FIFO_RECORDS = 128,
    parameter int unsigned ROW_W = 256,
    localparam int unsigned ROWS = 2 * FIFO_RECORDS,
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS),
    localparam int unsigned COUNT_W = $clog2(FIFO_RECORDS + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  rec_cfg_t                  cfg_i,
    input  logic                      commit_i,
    output logic                      free_o,
    output logic                      ram_re_o,
    output logic     [ROW_ADDR_W-1:0] ram_raddr_o,
    input  logic     [     ROW_W-1:0] ram_rdata_i,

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

    output logic [15:0] wr_index_o,
    output logic        stopped_o,
    output logic        idle_o,
    output logic        irq_pending_o,
    output logic        rec_irq_o,
    output logic        axi_error_o,
    output logic        drop_o,
    output rec_type_e   drop_type_o
);

  `include "lmk_assert.svh"

  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned TAG_W = $clog2(MAX_OUTSTANDING);
  localparam int unsigned BEAT_W = $clog2(REC_BEATS);
  localparam int unsigned BEATS_PER_ROW = ROW_W / 64;
  localparam int unsigned ROW_BEAT_W = $clog2(BEATS_PER_ROW);
  localparam int unsigned ROW_COUNT_W = $clog2(ROWS + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // RING INDEXES AND ISSUE
  logic [COUNT_W-1:0] unissued_q;  // committed records without a burst
  logic [  OUT_W-1:0] outstanding_q;  // bursts issued and not answered
  logic [  OUT_W-1:0] data_due_q;  // bursts issued whose data is not all sent
  logic [       15:0] issue_index_q;
  logic [       15:0] issue_next;
  logic [       15:0] write_index_q;
  logic [       15:0] write_next;
  logic               stopped_q;
  logic               restart_q;
  logic               restart_done;
  logic               ring_space;
  logic               issue_ready;  // every term but the response of this cycle
  logic               issue;
  logic               awvalid_q;
  logic [       31:0] awaddr_q;
  logic               aw_done;
  logic               w_done;
  logic               w_last_done;
  logic               b_done;
  logic               b_okay;
  logic               b_error;
  logic               publish;
  logic [  OUT_W-1:0] outstanding_next;
  logic               idle_q;

  assign issue_next = (issue_index_q + 1'b1 == cfg_i.size) ? '0 : issue_index_q + 1'b1;
  assign write_next = (write_index_q + 1'b1 == cfg_i.size) ? '0 : write_index_q + 1'b1;
  // The read index is compared with both candidates for the next issue index, so this compare
  // runs beside the wrap compare instead of after it
  assign ring_space = (issue_index_q + 1'b1 == cfg_i.size) ? (cfg_i.rd_index != '0)
      : (issue_index_q + 1'b1 != cfg_i.rd_index);

  // One cycle gap between addresses keeps awready out of the issue decision.
  // The restart pulse and an error response block issue from their own cycle on, because
  // restart_q and stopped_q only follow them a cycle later. The response enters the term last,
  // and the record count only picks its step up or down, to keep BVALID and BRESP off long paths.
  assign issue_ready = ready_q && cfg_i.enable && !awvalid_q
              && !stopped_q && !restart_q && !cfg_i.restart
              && (unissued_q != '0) && (outstanding_q < OUT_W'(MAX_OUTSTANDING)) && ring_space;
  assign issue = issue_ready && !b_error;

  assign aw_done = m_axi_awvalid_o && m_axi_awready_i;
  assign w_done = m_axi_wvalid_o && m_axi_wready_i;
  assign w_last_done = w_done && m_axi_wlast_o;
  // The top holds BREADY high in every cycle out of reset, so the reset stays out of this path
  assign b_done = m_axi_bvalid_i;
  assign b_okay = m_axi_bresp_i == RESP_OKAY;
  assign b_error = b_done && !b_okay;
  assign publish = b_done && b_okay && !stopped_q && !restart_q && !cfg_i.restart;
  assign restart_done = restart_q && (outstanding_q == '0);
  assign outstanding_next = outstanding_q + OUT_W'(issue) - OUT_W'(b_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= outstanding_next == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unissued_q <= '0;
      outstanding_q <= '0;
      data_due_q <= '0;
      issue_index_q <= '0;
      write_index_q <= '0;
      stopped_q <= 1'b0;
      restart_q <= 1'b0;
      awvalid_q <= 1'b0;
      awaddr_q <= '0;
    end else begin
      if (commit_i != issue) begin
        unissued_q <= commit_i ? unissued_q + 1'b1 : unissued_q - 1'b1;
      end
      outstanding_q <= outstanding_next;
      data_due_q <= data_due_q + OUT_W'(issue) - OUT_W'(w_last_done);

      if (issue) begin
        awvalid_q <= 1'b1;
        awaddr_q  <= {cfg_i.base[31:6], 6'b0} + {10'b0, issue_index_q, 6'b0};
      end else if (aw_done) begin
        awvalid_q <= 1'b0;
      end

      if (restart_done) begin
        restart_q <= 1'b0;
        stopped_q <= 1'b0;
        issue_index_q <= '0;
        write_index_q <= '0;
      end else begin
        if (cfg_i.restart) begin
          restart_q <= 1'b1;
        end
        if (b_error) begin
          stopped_q <= 1'b1;
        end
        if (issue) begin
          issue_index_q <= issue_next;
        end
        if (publish) begin
          write_index_q <= write_next;
        end
      end
    end
  end

  // ROW PREFETCH
  logic [ROW_COUNT_W-1:0] unread_rows_q;
  logic [ ROW_ADDR_W-1:0] read_row_q;
  logic                   read_inflight_q;
  logic [      ROW_W-1:0] row_buffer_q    [2];
  logic [            1:0] buffer_count_q;
  logic                   buffer_head_q;
  logic                   buffer_tail_q;
  logic                   row_read;
  logic                   row_pop;
  logic [     BEAT_W-1:0] beat_q;

  // beat_q follows the W channel, stage_beat_q counts the words taken into the W register, and
  // stage_due_q the bursts whose words are not all taken.
  logic [     BEAT_W-1:0] stage_beat_q;
  logic [      OUT_W-1:0] stage_due_q;
  logic                   stage_ready;
  logic                   beat_valid;
  logic                   beat_take;
  logic                   stage_last;

  // Keep at most two rows buffered or in flight. The second row covers the read latency.
  assign row_read = (unread_rows_q != '0) && ((2'(read_inflight_q) + buffer_count_q) < 2'd2);
  assign row_pop  = beat_take && (stage_beat_q[ROW_BEAT_W-1:0] == ROW_BEAT_W'(BEATS_PER_ROW - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_rows_q <= '0;
      read_row_q <= '0;
      read_inflight_q <= 1'b0;
      buffer_count_q <= '0;
      buffer_head_q <= 1'b0;
      buffer_tail_q <= 1'b0;
      beat_q <= '0;
      stage_beat_q <= '0;
      stage_due_q <= '0;
    end else begin
      unread_rows_q   <= unread_rows_q + (commit_i ? ROW_COUNT_W'(2) : '0) - ROW_COUNT_W'(row_read);
      read_inflight_q <= row_read;
      if (row_read) begin
        read_row_q <= read_row_q + 1'b1;
      end
      buffer_count_q <= buffer_count_q + 2'(read_inflight_q) - 2'(row_pop);
      if (read_inflight_q) begin
        buffer_tail_q <= !buffer_tail_q;
      end
      if (row_pop) begin
        buffer_head_q <= !buffer_head_q;
      end
      if (w_done) begin
        beat_q <= beat_q + 1'b1;
      end
      if (beat_take) begin
        stage_beat_q <= stage_beat_q + 1'b1;
      end
      stage_due_q <= stage_due_q + OUT_W'(issue) - OUT_W'(beat_take && stage_last);
    end
  end

  // Row buffer is data only, qualified by buffer_count_q.
  always_ff @(posedge clk_i) begin
    if (read_inflight_q) begin
      row_buffer_q[buffer_tail_q] <= ram_rdata_i;
    end
  end

  assign ram_re_o = row_read;
  assign ram_raddr_o = read_row_q;

  // WRITE DATA
  // The beats leave through a register, which takes the next beat whenever it is empty or its
  // beat is accepted, so the W channel keeps one beat a cycle.
  logic        wvalid_q;
  logic [63:0] wdata_q;
  logic        wlast_q;

  assign stage_ready = !wvalid_q || m_axi_wready_i;
  assign beat_valid  = (stage_due_q != '0) && (buffer_count_q != '0);
  assign beat_take   = beat_valid && stage_ready;
  assign stage_last  = stage_beat_q == BEAT_W'(REC_BEATS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q <= 1'b0;
      wlast_q  <= 1'b0;
    end else if (beat_take) begin
      wvalid_q <= 1'b1;
      wlast_q  <= stage_last;
    end else if (m_axi_wready_i) begin
      wvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      wdata_q <= row_buffer_q[buffer_head_q][64*stage_beat_q[ROW_BEAT_W-1:0]+:64];
    end
  end

  assign m_axi_wvalid_o = wvalid_q;
  assign m_axi_wdata_o = wdata_q;
  assign m_axi_wlast_o = wlast_q;
  assign m_axi_wstrb_o = '1;
  assign free_o = w_last_done;

  // Record type of each burst in flight, taken from byte 0 of beat 0, for drop counting
  localparam int unsigned TYPE_W = $bits(rec_type_e);

  rec_type_e [MAX_OUTSTANDING-1:0] burst_type_q;
  logic      [          TAG_W-1:0] w_tag_q;
  logic      [          TAG_W-1:0] b_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_type_q <= {MAX_OUTSTANDING{REC_DUMP}};
      w_tag_q <= '0;
      b_tag_q <= '0;
    end else begin
      if (w_done && (beat_q == '0)) begin
        burst_type_q[w_tag_q] <= rec_type_e'(m_axi_wdata_o[TYPE_W-1:0]);
      end
      if (w_last_done) begin
        w_tag_q <= w_tag_q + 1'b1;
      end
      if (b_done) begin
        b_tag_q <= b_tag_q + 1'b1;
      end
    end
  end

  // ADDRESS AND RESPONSE CHANNELS
  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = awaddr_q;
  assign m_axi_awlen_o = 8'(REC_BEATS - 1);
  assign m_axi_awsize_o = 3'd3;
  assign m_axi_awburst_o = BURST_INCR;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;

  // COALESCING
  // The count and its compare are formed for both outcomes of the response, which publish picks
  // last, so BVALID and BRESP stay off the adder and the compare.
  logic [15:0] unreported_q;
  logic [15:0] unreported_plus;
  logic [15:0] unreported_next;
  logic [31:0] age_q;
  logic [15:0] count_limit;
  logic        count_hit;
  logic        time_hit;
  logic        fire;
  logic        irq_q;
  logic        pending_q;  // some record is not yet reported

  assign unreported_plus = (unreported_q == 16'hFFFF) ? unreported_q : unreported_q + 1'b1;
  assign unreported_next = publish ? unreported_plus : unreported_q;
  assign count_limit = (cfg_i.coal_count == '0) ? 16'd1 : cfg_i.coal_count;
  assign count_hit = publish ? (unreported_plus >= count_limit) : (unreported_q >= count_limit);
  assign time_hit = (cfg_i.coal_timeout != '0) && (unreported_q != '0)
                 && (age_q >= cfg_i.coal_timeout);
  assign fire = count_hit || time_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreported_q <= '0;
      age_q <= '0;
      irq_q <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      irq_q <= fire;
      pending_q <= !fire && (unreported_next != '0);
      if (fire) begin
        unreported_q <= '0;
        age_q <= '0;
      end else begin
        unreported_q <= unreported_next;
        if (unreported_q == '0) begin
          age_q <= publish ? 32'd1 : 32'd0;
        end else if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
      end
    end
  end

  // ERRORS, DROPS AND STATUS
  logic axi_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_error_q <= 1'b0;
    end else begin
      axi_error_q <= b_done && !b_okay;
    end
  end

  assign axi_error_o = axi_error_q;
  assign drop_o = b_done && !publish;
  assign drop_type_o = burst_type_q[b_tag_q];
  assign rec_irq_o = irq_q;
  assign irq_pending_o = pending_q;
  assign wr_index_o = write_index_q;
  assign stopped_o = stopped_q;
  assign idle_o = idle_q;

  // Response ID is always 0 and the data word above the type byte is not inspected
  logic unused_bits;
  assign unused_bits = ^{m_axi_bid_i, m_axi_wdata_o[63:TYPE_W]};

  // ASSERTIONS
  `LMK_ASSERT_HANDSHAKE(a_aw_handshake, m_axi_awvalid_o, m_axi_awready_i, m_axi_awaddr_o, clk_i,
                        rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_w_handshake, m_axi_wvalid_o, m_axi_wready_i, {
                        m_axi_wdata_o, m_axi_wlast_o}, clk_i, rst_ni)
  `LMK_ASSERT(a_outstanding_bound, outstanding_q <= OUT_W'(MAX_OUTSTANDING), clk_i, rst_ni)
  `LMK_ASSERT(a_b_after_data, !b_done || (outstanding_q > data_due_q), clk_i, rst_ni)
  `LMK_ASSERT(a_b_id_zero, !m_axi_bvalid_i || (m_axi_bid_i == '0), clk_i, rst_ni)
  `LMK_ASSERT(a_data_due_bound, data_due_q <= outstanding_q, clk_i, rst_ni)
  `LMK_ASSERT(a_buffer_bound, (2'(read_inflight_q) + buffer_count_q) <= 2'd2, clk_i, rst_ni)
  `LMK_ASSERT(a_buffer_no_underflow, !(row_pop && (buffer_count_q == '0)), clk_i, rst_ni)
  `LMK_ASSERT(a_stage_due_bound, stage_due_q <= data_due_q, clk_i, rst_ni)
  `LMK_ASSERT(a_beat_in_step, m_axi_wvalid_o |-> (stage_beat_q == beat_q + 1'b1), clk_i, rst_ni)
  `LMK_ASSERT(a_last_in_step,
              m_axi_wvalid_o |-> (m_axi_wlast_o == (beat_q == BEAT_W'(REC_BEATS - 1))), clk_i,
              rst_ni)
  `LMK_ASSERT(a_idle_view, idle_o == (outstanding_q == '0), clk_i, rst_ni)
  `LMK_ASSERT(a_pending_view, irq_pending_o == (unreported_q != '0), clk_i, rst_ni)
  `LMK_ASSERT(a_unissued_bound, unissued_q <= COUNT_W'(FIFO_RECORDS), clk_i, rst_ni)
  `LMK_ASSERT(a_aligned, awaddr_q[5:0] == 6'b0, clk_i, rst_ni)
  `LMK_ASSERT(a_index_in_order, (write_index_q == $past(write_index_q)
              ) || (write_index_q == '0) || (write_index_q == $past(write_index_q) + 1'b1), clk_i,
              rst_ni)
  `LMK_ASSERT(a_index_only_on_okay, (write_index_q == $past(write_index_q)) || $past(publish)
              || $past(restart_done), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_awvalid_known, m_axi_awvalid_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_wvalid_known, m_axi_wvalid_o, clk_i, rst_ni)
  `LMK_COVER(c_four_outstanding, outstanding_q == OUT_W'(MAX_OUTSTANDING), clk_i, rst_ni)
  `LMK_ASSERT(a_no_issue_on_error, !(b_error && issue), clk_i, rst_ni)
  `LMK_ASSERT(a_no_issue_stopped, !(stopped_q && issue), clk_i, rst_ni)
  `LMK_COVER(c_error_response, b_done && !b_okay, clk_i, rst_ni)
  `LMK_COVER(c_issue_held_by_error, b_error && issue_ready, clk_i, rst_ni)
  `LMK_COVER(c_restart_busy, cfg_i.restart && (outstanding_q != '0), clk_i, rst_ni)
  `LMK_COVER(c_ring_full, cfg_i.enable && !ring_space && (unissued_q != '0), clk_i, rst_ni)
  `LMK_COVER(c_timeout_fire, time_hit && !count_hit, clk_i, rst_ni)

  // NO DUPLICATION
  // Sequence numbers leave in strictly increasing order, so none is written twice. The check
  // flops have no load outside the assertions and are removed by synthesis.
  logic [31:0] last_sequence_q;
  logic        sent_any_q;
  logic        beat0_done;
  logic [31:0] sequence_step;

  assign beat0_done = w_done && (beat_q == '0);
  assign sequence_step = m_axi_wdata_o[63:32] - last_sequence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sequence_q <= '0;
      sent_any_q <= 1'b0;
    end else if (beat0_done) begin
      last_sequence_q <= m_axi_wdata_o[63:32];
      sent_any_q <= 1'b1;
    end
  end

  `LMK_ASSERT(a_sequence_increases,
              !(beat0_done && sent_any_q) || ((sequence_step != '0) && !sequence_step[31]), clk_i,
              rst_ni)
  `LMK_PROVE(p_sequence_increases,
             !(beat0_done && sent_any_q) || ((sequence_step != '0) && !sequence_step[31]), clk_i,
             rst_ni)

endmodule
