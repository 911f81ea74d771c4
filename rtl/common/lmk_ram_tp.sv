// Two-port RAM wrapper, one write port and one read port, one-cycle read latency.
module lmk_ram_tp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 128,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o
);

  `include "lmk_assert.svh"

  localparam int unsigned BITS = DEPTH * WIDTH;

`ifdef LMK_SRAM_MACROS
  localparam bit USE_MACRO = BITS > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef LMK_SRAM_MACROS
    localparam int unsigned TILE_W = 32;
    localparam int unsigned TILES = (WIDTH + TILE_W - 1) / TILE_W;
    logic [TILES*TILE_W-1:0] din;
    logic [TILES*TILE_W-1:0] dout;

    assign din = {{(TILES * TILE_W - WIDTH){1'b0}}, wdata_i};

    // Port A writes and port B reads.
    for (genvar t = 0; t < TILES; t++) begin : g_tile
      if (DEPTH == 1024) begin : g_1024
        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK(clk_i), .A_MEN(we_i), .A_WEN(we_i), .A_REN(1'b0), .A_ADDR(waddr_i),
          .A_DIN(din[t*TILE_W+:TILE_W]), .A_DLY(1'b1), .A_DOUT(), .A_BM({TILE_W{1'b1}}),
          .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0),
          .B_CLK(clk_i), .B_MEN(re_i), .B_WEN(1'b0), .B_REN(re_i), .B_ADDR(raddr_i),
          .B_DIN('0), .B_DLY(1'b1), .B_DOUT(dout[t*TILE_W+:TILE_W]), .B_BM('0),
          .B_BIST_CLK(1'b0), .B_BIST_EN(1'b0), .B_BIST_MEN(1'b0), .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0), .B_BIST_ADDR('0), .B_BIST_DIN('0), .B_BIST_BM('0)
        );
      end else if (DEPTH == 512) begin : g_512
        RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK(clk_i), .A_MEN(we_i), .A_WEN(we_i), .A_REN(1'b0), .A_ADDR(waddr_i),
          .A_DIN(din[t*TILE_W+:TILE_W]), .A_DLY(1'b1), .A_DOUT(), .A_BM({TILE_W{1'b1}}),
          .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0),
          .B_CLK(clk_i), .B_MEN(re_i), .B_WEN(1'b0), .B_REN(re_i), .B_ADDR(raddr_i),
          .B_DIN('0), .B_DLY(1'b1), .B_DOUT(dout[t*TILE_W+:TILE_W]), .B_BM('0),
          .B_BIST_CLK(1'b0), .B_BIST_EN(1'b0), .B_BIST_MEN(1'b0), .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0), .B_BIST_ADDR('0), .B_BIST_DIN('0), .B_BIST_BM('0)
        );
      end else if (DEPTH <= 64) begin : g_64
        // The 64-word macro has no bit mask and no test port.
        logic [5:0] waddr;
        logic [5:0] raddr;

        assign waddr = 6'(waddr_i);
        assign raddr = 6'(raddr_i);

        RM_IHPSG13_2P_64x32_c2 u_macro (
          .A_CLK(clk_i), .A_MEN(we_i), .A_WEN(we_i), .A_REN(1'b0), .A_ADDR(waddr),
          .A_DIN(din[t*TILE_W+:TILE_W]), .A_DLY(1'b1), .A_DOUT(),
          .B_CLK(clk_i), .B_MEN(re_i), .B_WEN(1'b0), .B_REN(re_i), .B_ADDR(raddr),
          .B_DIN('0), .B_DLY(1'b1), .B_DOUT(dout[t*TILE_W+:TILE_W])
        );
      end else begin : g_256
        RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK(clk_i), .A_MEN(we_i), .A_WEN(we_i), .A_REN(1'b0), .A_ADDR(waddr_i),
          .A_DIN(din[t*TILE_W+:TILE_W]), .A_DLY(1'b1), .A_DOUT(), .A_BM({TILE_W{1'b1}}),
          .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0),
          .B_CLK(clk_i), .B_MEN(re_i), .B_WEN(1'b0), .B_REN(re_i), .B_ADDR(raddr_i),
          .B_DIN('0), .B_DLY(1'b1), .B_DOUT(dout[t*TILE_W+:TILE_W]), .B_BM('0),
          .B_BIST_CLK(1'b0), .B_BIST_EN(1'b0), .B_BIST_MEN(1'b0), .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0), .B_BIST_ADDR('0), .B_BIST_DIN('0), .B_BIST_BM('0)
        );
      end
    end

    assign rdata_o = dout[WIDTH-1:0];
`endif
  end else begin : g_flops
    // BEHAVIORAL MODEL
    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      // Addresses past the depth of an array that is not a power of two are never used.
      if (we_i && (32'(waddr_i) < DEPTH)) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i && (32'(raddr_i) < DEPTH)) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  initial begin
    assert (BITS <= 4096 || DEPTH <= 64 || DEPTH inside {256, 512, 1024})
      else $error("lmk_ram_tp: no macro of depth %0d", DEPTH);
  end

endmodule
