// First-in first-out queue held in flops, or in a RAM with a registered head.
module lmk_bsync_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter type T = logic,
    parameter bit IN_RAM = 1'b0,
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
    output logic valid_o
);

  `include "lmk_assert.svh"

  logic [PTR_W-1:0] wr_q;
  logic [PTR_W-1:0] rd_q;
  logic [CNT_W-1:0] count_q;  // entries in the storage
  logic             take;  // an entry leaves the storage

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
      if (take) begin
        rd_q <= (rd_q == PTR_W'(DEPTH - 1)) ? '0 : rd_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push_i) - CNT_W'(take);
    end
  end

  assign full_o = count_q == CNT_W'(DEPTH);

  if (IN_RAM) begin : g_ram
    // STORAGE
    // The head is fetched into a register one cycle after it is freed, so the queue gives at most
    // one entry every other cycle.
    logic fetch_q;
    logic head_valid_q;
    T     head_q;
    T     read_data;

    assign take = (count_q != '0) && !fetch_q && (!head_valid_q || pop_i);

    lmk_ram_tp #(
        .DEPTH(DEPTH),
        .WIDTH($bits(T))
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (push_i),
        .waddr_i(wr_q),
        .wdata_i(data_i),
        .re_i   (take),
        .raddr_i(rd_q),
        .rdata_o(read_data)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_q <= 1'b0;
        head_valid_q <= 1'b0;
      end else begin
        fetch_q <= take;
        if (fetch_q) begin
          head_valid_q <= 1'b1;
        end else if (pop_i) begin
          head_valid_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (fetch_q) begin
        head_q <= read_data;
      end
    end

    assign data_o  = head_q;
    assign valid_o = head_valid_q;

    `LMK_ASSERT(a_fetch_free, !(fetch_q && head_valid_q), clk_i, rst_ni)
  end else begin : g_flops
    // STORAGE
    T mem_q[DEPTH];

    assign take = pop_i;

    always_ff @(posedge clk_i) begin
      if (push_i) begin
        mem_q[wr_q] <= data_i;
      end
    end

    assign data_o  = mem_q[rd_q];
    assign valid_o = count_q != '0;
  end

  // ASSERTIONS
  `LMK_ASSERT(a_no_overflow, !(push_i && full_o), clk_i, rst_ni)
  `LMK_ASSERT(a_no_underflow, !(pop_i && !valid_o), clk_i, rst_ni)
  `LMK_ASSERT(a_count_range, count_q <= CNT_W'(DEPTH), clk_i, rst_ni)

endmodule
