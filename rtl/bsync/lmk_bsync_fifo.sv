// Small first-in first-out queue held in flops.
module lmk_bsync_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter type T = logic,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic push_i,
    input  T     data_i,
    output logic full_o,
    input  logic pop_i,
    output T     data_o,
    output logic empty_o
);

  `include "lmk_assert.svh"

  T                 mem_q   [DEPTH];
  logic [PTR_W-1:0] wr_q;
  logic [PTR_W-1:0] rd_q;
  logic [CNT_W-1:0] count_q;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        wr_q <= (wr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_q + 1'b1;
      end
      if (pop_i) begin
        rd_q <= (rd_q == PTR_W'(DEPTH - 1)) ? '0 : rd_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push_i) - CNT_W'(pop_i);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_q] <= data_i;
    end
  end

  assign data_o  = mem_q[rd_q];
  assign full_o  = count_q == CNT_W'(DEPTH);
  assign empty_o = count_q == '0;

  // ASSERTIONS
  `LMK_ASSERT(a_no_overflow, !(push_i && full_o), clk_i, rst_ni)
  `LMK_ASSERT(a_no_underflow, !(pop_i && empty_o), clk_i, rst_ni)
  `LMK_ASSERT(a_count_range, count_q <= CNT_W'(DEPTH), clk_i, rst_ni)

endmodule
