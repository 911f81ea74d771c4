// Replica register of the search array and its code window prefetch.
module lmk_acq_code
  import lmk_pkg::*;
  import lmk_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,  // parameters below are valid, begin fetching
    input band_e band_i,
    input logic [PRN_W-1:0] prn_i,
    input logic [CHIP_W-1:0] length_i,  // N
    input logic [CHIP_W-1:0] base_i,  // 64 lag_first mod N
    input logic [WINDOW_COUNT_W-1:0] windows_i,  // stream windows of a pass
    input logic [7:0] lag_count_i,
    input logic [7:0] bin_count_i,
    output logic ready_o,  // the first pass can begin
    input logic load_i,  // first sample of the search is one stage away
    input logic step_i,  // a sample is in the array
    input logic pass_end_i,
    input logic final_i,
    output logic [LAGS-1:0] replica_o,
    output cgen_req_t cgen_req_o,
    input logic cgen_gnt_i,
    input cgen_rsp_t cgen_rsp_i
);

  `include "lmk_assert.svh"

  localparam int unsigned PREFETCH_WINDOWS = LAGS / 2 / CODE_WIN;
  localparam int unsigned WORD_W = $clog2(PREFETCH_WINDOWS);
  localparam int unsigned FILL_W = WORD_W + 1;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam logic [CHIP_W-1:0] GROUP_STEP = CHIP_W'(LAGS / 2);
  localparam logic [CHIP_W-1:0] WINDOW_STEP = CHIP_W'(CODE_WIN);

  typedef struct packed {
    logic              stream;
    logic [WORD_W-1:0] word;
  } dest_t;

  // PREFETCH WALK
  logic [       7:0] pre_bin_q;
  logic [       7:0] pre_group_q;
  logic [CHIP_W-1:0] pre_base_q;
  logic [CHIP_W-1:0] pre_chip_q;
  logic [WORD_W-1:0] pre_word_q;
  logic              pre_done_q;
  logic [FILL_W-1:0] fill_issued_q;
  logic [FILL_W-1:0] fill_received_q;
  logic              pre_want;
  logic              pre_issue;
  logic              pre_pass_last;
  logic [CHIP_W-1:0] pre_next_base;

  assign pre_want = !pre_done_q && fill_issued_q != FILL_W'(PREFETCH_WINDOWS);
  assign pre_pass_last = pre_bin_q == bin_count_i - 8'd1 && pre_group_q == lag_count_i - 8'd1;
  assign pre_next_base = pre_bin_q == bin_count_i - 8'd1 ? chip_add(
      pre_base_q, GROUP_STEP, length_i
  ) : pre_base_q;

  // STREAM WALK
  logic [               7:0] str_bin_q;
  logic [               7:0] str_group_q;
  logic [        CHIP_W-1:0] str_base_q;
  logic [        CHIP_W-1:0] str_chip_q;
  logic [WINDOW_COUNT_W-1:0] str_window_q;
  logic                      str_done_q;
  logic [     QUEUE_PTR_W:0] credit_q;
  logic                      str_want;
  logic                      str_issue;
  logic                      str_urgent;
  logic                      str_pass_last;
  logic [        CHIP_W-1:0] str_next_base;
  logic                      pop;

  assign str_want = !str_done_q && credit_q != '0;
  assign str_pass_last = str_bin_q == bin_count_i - 8'd1 && str_group_q == lag_count_i - 8'd1;
  assign str_next_base = str_bin_q == bin_count_i - 8'd1 ? chip_add(
      str_base_q, GROUP_STEP, length_i
  ) : str_base_q;

  // REQUEST REGISTER
  logic               req_valid_q;
  logic  [CHIP_W-1:0] req_chip_q;
  band_e              req_band_q;  // copies of the signal, so the port leaves from its own flops
  logic  [ PRN_W-1:0] req_prn_q;
  dest_t              req_dest_q;
  logic               req_free;
  logic               grant;

  assign grant = req_valid_q && cgen_gnt_i;
  assign req_free = !req_valid_q || cgen_gnt_i;
  // The queue is kept at two windows or more first, then the prefetch goes ahead of the rest of
  // the queue, so that the first pass can begin early.
  assign str_urgent = str_want && credit_q > (QUEUE_PTR_W + 1)'(QUEUE_DEPTH - 2);
  assign pre_issue = req_free && !str_urgent && pre_want;
  assign str_issue = req_free && !pre_issue && str_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_chip_q  <= '0;
      req_band_q  <= BAND_GPS;
      req_prn_q   <= '0;
      req_dest_q  <= '0;
    end else if (start_i) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= str_issue || pre_issue;
      if (str_issue || pre_issue) begin
        req_band_q <= band_i;
        req_prn_q  <= prn_i;
      end
      if (str_issue) begin
        req_chip_q <= str_chip_q;
        req_dest_q <= '{stream: 1'b1, word: '0};
      end else if (pre_issue) begin
        req_chip_q <= pre_chip_q;
        req_dest_q <= '{stream: 1'b0, word: pre_word_q};
      end
    end
  end

  always_comb begin
    cgen_req_o = '0;
    cgen_req_o.valid = req_valid_q;
    cgen_req_o.band = req_band_q;
    cgen_req_o.prn = req_prn_q;
    cgen_req_o.chip = req_chip_q;
  end

  // WALK UPDATE
  logic load_event;

  assign load_event = load_i || (step_i && pass_end_i && !final_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_bin_q <= '0;
      pre_group_q <= '0;
      pre_base_q <= '0;
      pre_chip_q <= '0;
      pre_word_q <= '0;
      pre_done_q <= 1'b1;
      str_bin_q <= '0;
      str_group_q <= '0;
      str_base_q <= '0;
      str_chip_q <= '0;
      str_window_q <= '0;
      str_done_q <= 1'b1;
      credit_q <= '0;
    end else if (start_i) begin
      pre_bin_q <= '0;
      pre_group_q <= '0;
      pre_base_q <= base_i;
      pre_chip_q <= base_i;
      pre_word_q <= '0;
      pre_done_q <= 1'b0;
      str_bin_q <= '0;
      str_group_q <= '0;
      str_base_q <= base_i;
      str_chip_q <= chip_add(base_i, GROUP_STEP, length_i);
      str_window_q <= '0;
      str_done_q <= 1'b0;
      credit_q <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH);
    end else begin
      if (pre_issue) begin
        pre_word_q <= pre_word_q + WORD_W'(1);
        if (pre_word_q == WORD_W'(PREFETCH_WINDOWS - 1)) begin
          pre_base_q <= pre_next_base;
          pre_chip_q <= pre_next_base;
          pre_done_q <= pre_pass_last;
          if (pre_bin_q == bin_count_i - 8'd1) begin
            pre_bin_q   <= '0;
            pre_group_q <= pre_group_q + 8'd1;
          end else begin
            pre_bin_q <= pre_bin_q + 8'd1;
          end
        end else begin
          pre_chip_q <= chip_add(pre_chip_q, WINDOW_STEP, length_i);
        end
      end

      if (str_issue) begin
        if (str_window_q == windows_i - WINDOW_COUNT_W'(1)) begin
          str_window_q <= '0;
          str_base_q   <= str_next_base;
          str_chip_q   <= chip_add(str_next_base, GROUP_STEP, length_i);
          str_done_q   <= str_pass_last;
          if (str_bin_q == bin_count_i - 8'd1) begin
            str_bin_q   <= '0;
            str_group_q <= str_group_q + 8'd1;
          end else begin
            str_bin_q <= str_bin_q + 8'd1;
          end
        end else begin
          str_window_q <= str_window_q + WINDOW_COUNT_W'(1);
          str_chip_q   <= chip_add(str_chip_q, WINDOW_STEP, length_i);
        end
      end

      credit_q <= credit_q - (QUEUE_PTR_W + 1)'(str_issue) + (QUEUE_PTR_W + 1)'(pop);
    end
  end

  // RESPONSE ROUTING
  // Responses keep the order of the grants, so a small queue of destinations routes them.
  dest_t [TAG_DEPTH-1:0] tag_q;
  logic  [  TAG_PTR_W:0] tag_wr_q;
  logic  [  TAG_PTR_W:0] tag_rd_q;
  dest_t                 rsp_dest;

  assign rsp_dest = tag_q[tag_rd_q[TAG_PTR_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_q <= '0;
      tag_rd_q <= '0;
    end else begin
      if (grant) begin
        tag_wr_q <= tag_wr_q + (TAG_PTR_W + 1)'(1);
      end
      if (cgen_rsp_i.valid) begin
        tag_rd_q <= tag_rd_q + (TAG_PTR_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      tag_q[tag_wr_q[TAG_PTR_W-1:0]] <= req_dest_q;
    end
  end

  // PREFETCH REGISTER
  logic [LAGS/2-1:0] shadow_q;
  logic              shadow_full;

  assign shadow_full = fill_received_q == FILL_W'(PREFETCH_WINDOWS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_issued_q   <= '0;
      fill_received_q <= '0;
    end else if (start_i || load_event) begin
      fill_issued_q   <= '0;
      fill_received_q <= '0;
    end else begin
      if (pre_issue) begin
        fill_issued_q <= fill_issued_q + FILL_W'(1);
      end
      if (cgen_rsp_i.valid && !rsp_dest.stream) begin
        fill_received_q <= fill_received_q + FILL_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cgen_rsp_i.valid && !rsp_dest.stream) begin
      shadow_q[CODE_WIN*rsp_dest.word+:CODE_WIN] <= cgen_rsp_i.chips;
    end
  end

  // STREAM QUEUE
  logic [QUEUE_DEPTH-1:0][CODE_WIN-1:0] queue_q;
  logic [  QUEUE_PTR_W:0]               queue_wr_q;
  logic [  QUEUE_PTR_W:0]               queue_rd_q;
  logic [  QUEUE_PTR_W:0]               queue_count;
  logic                                 push;

  assign push = cgen_rsp_i.valid && rsp_dest.stream;
  assign queue_count = queue_wr_q - queue_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
    end else if (start_i) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
    end else begin
      if (push) begin
        queue_wr_q <= queue_wr_q + (QUEUE_PTR_W + 1)'(1);
      end
      if (pop) begin
        queue_rd_q <= queue_rd_q + (QUEUE_PTR_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[queue_wr_q[QUEUE_PTR_W-1:0]] <= cgen_rsp_i.chips;
    end
  end

  assign ready_o = shadow_full && queue_count >= (QUEUE_PTR_W + 1)'(2);

  // REPLICA REGISTER
  // Stage j holds the chip of lag j for the sample in the array, two stages a chip.
  logic [    LAGS-1:0] replica_q;
  logic [CODE_WIN-1:0] window_q;
  logic [         3:0] chip_q;
  logic                half_q;
  logic                shift;
  logic [    LAGS-1:0] expanded;

  assign shift = step_i && !pass_end_i;
  assign pop   = load_event || (shift && half_q && chip_q == 4'(CODE_WIN - 1));

  for (genvar stage = 0; stage < LAGS; stage++) begin : g_expand
    assign expanded[stage] = shadow_q[stage/2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chip_q <= '0;
      half_q <= 1'b0;
    end else if (load_event) begin
      chip_q <= '0;
      half_q <= 1'b0;
    end else if (shift) begin
      half_q <= !half_q;
      if (half_q) begin
        chip_q <= chip_q + 4'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_event) begin
      replica_q <= expanded;
    end else if (shift) begin
      replica_q <= {window_q[chip_q], replica_q[LAGS-1:1]};
    end
    if (pop) begin
      window_q <= queue_q[queue_rd_q[QUEUE_PTR_W-1:0]];
    end
  end

  assign replica_o = replica_q;

  // ASSERTIONS
  `LMK_ASSERT(a_no_underrun, pop |-> queue_count != '0, clk_i, rst_ni)
  `LMK_ASSERT(a_no_overflow, push |-> queue_count != (QUEUE_PTR_W + 1)'(QUEUE_DEPTH) || pop, clk_i,
              rst_ni)
  `LMK_ASSERT(a_prefetch_ready, load_event |-> shadow_full, clk_i, rst_ni)
  `LMK_ASSERT(a_tag_depth, tag_wr_q - tag_rd_q <= (TAG_PTR_W + 1)'(TAG_DEPTH), clk_i, rst_ni)
  `LMK_ASSERT(a_rsp_expected, cgen_rsp_i.valid |-> tag_wr_q != tag_rd_q, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_cgen_hold, cgen_req_o.valid, cgen_gnt_i, cgen_req_o, clk_i, rst_ni)

endmodule
