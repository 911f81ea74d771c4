// Aiding message FIFO in a two-port RAM, with the head held in a register.
module lmk_aid_fifo
  import lmk_pkg::*;
#(
    parameter  int unsigned DEPTH = AID_DEPTH,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 push_i,
    input  aid_msg_t             data_i,
    output logic                 head_valid_o,
    output aid_msg_t             head_o,
    input  logic                 pop_i,         // the head is taken
    output logic     [CNT_W-1:0] count_o        // messages held, the head included
);

  `include "lmk_assert.svh"

  logic     [PTR_W-1:0] wr_q;
  logic     [PTR_W-1:0] rd_q;
  logic     [CNT_W-1:0] stored_q;  // rows written and not yet fetched
  logic                 fetch;
  logic                 fetch_q;  // read data arrives in this cycle
  logic                 head_valid_q;
  aid_msg_t             head_q;
  aid_msg_t             read_data;

  // POINTERS
  // A row is fetched once the head is free or leaves, one read at a time, so the head refills two
  // cycles after it is taken.
  assign fetch = (stored_q != '0) && !fetch_q && (!head_valid_q || pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      stored_q <= '0;
      fetch_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_i) begin
        wr_q <= (wr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_q + 1'b1;
      end
      if (fetch) begin
        rd_q <= (rd_q == PTR_W'(DEPTH - 1)) ? '0 : rd_q + 1'b1;
      end
      stored_q <= stored_q + CNT_W'(push_i) - CNT_W'(fetch);
      fetch_q  <= fetch;
      if (fetch_q) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // STORAGE
  lmk_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH($bits(aid_msg_t))
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(wr_q),
      .wdata_i(data_i),
      .re_i   (fetch),
      .raddr_i(rd_q),
      .rdata_o(read_data)
  );

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      head_q <= read_data;
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_o = head_q;
  assign count_o = stored_q + CNT_W'(fetch_q) + CNT_W'(head_valid_q);

  // ASSERTIONS
  `LMK_ASSERT(a_no_overflow, !(push_i && (stored_q == CNT_W'(DEPTH))), clk_i, rst_ni)
  `LMK_ASSERT(a_no_underflow, !(pop_i && !head_valid_q), clk_i, rst_ni)
  `LMK_ASSERT(a_stored_range, stored_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `LMK_ASSERT(a_fetch_into_free_head, !(fetch_q && head_valid_q), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_head_known, head_valid_q ? head_q : '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Order check: every row carries the number of its push, and the heads must come out numbered
  // one after the other.
  logic [31:0] push_number_q;
  logic [31:0] head_number_q;
  logic [31:0] next_head_q;
  logic [31:0] row_number_q[DEPTH];
  aid_msg_t    row_copy_q[DEPTH];
  aid_msg_t    head_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_number_q <= '0;
      next_head_q   <= '0;
    end else begin
      if (push_i) begin
        push_number_q <= push_number_q + 1'b1;
      end
      if (fetch_q) begin
        next_head_q <= next_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      row_number_q[wr_q] <= push_number_q;
      row_copy_q[wr_q]   <= data_i;
    end
    if (fetch) begin
      head_number_q <= row_number_q[rd_q];
      head_copy_q   <= row_copy_q[rd_q];
    end
  end

  `LMK_ASSERT(a_head_in_order, fetch_q |-> (head_number_q == next_head_q), clk_i, rst_ni)
  `LMK_ASSERT(a_head_as_written, fetch_q |-> (read_data == head_copy_q), clk_i, rst_ni)
`endif

endmodule
