// Single-port RAM wrapper with one-cycle read latency and a bit mask.
module lmk_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic [WIDTH-1:0]  wmask_i,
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
    localparam int unsigned TILE_W = 64;
    localparam int unsigned TILES = (WIDTH + TILE_W - 1) / TILE_W;
    logic [TILES*TILE_W-1:0] din;
    logic [TILES*TILE_W-1:0] mask;
    logic [TILES*TILE_W-1:0] dout;

    assign din = {{(TILES * TILE_W - WIDTH){1'b0}}, wdata_i};
    assign mask = {{(TILES * TILE_W - WIDTH){1'b0}}, wmask_i};

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      if (DEPTH == 2048) begin : g_2048
        RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK(clk_i), .A_MEN(req_i), .A_WEN(req_i & we_i), .A_REN(req_i & ~we_i),
          .A_ADDR(addr_i), .A_DIN(din[t*TILE_W+:TILE_W]), .A_DLY(1'b1),
          .A_DOUT(dout[t*TILE_W+:TILE_W]), .A_BM(mask[t*TILE_W+:TILE_W]),
          .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0)
        );
      end else if (DEPTH == 1024) begin : g_1024
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK(clk_i), .A_MEN(req_i), .A_WEN(req_i & we_i), .A_REN(req_i & ~we_i),
          .A_ADDR(addr_i), .A_DIN(din[t*TILE_W+:TILE_W]), .A_DLY(1'b1),
          .A_DOUT(dout[t*TILE_W+:TILE_W]), .A_BM(mask[t*TILE_W+:TILE_W]),
          .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0)
        );
      end else if (DEPTH == 512) begin : g_512
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK(clk_i), .A_MEN(req_i), .A_WEN(req_i & we_i), .A_REN(req_i & ~we_i),
          .A_ADDR(addr_i), .A_DIN(din[t*TILE_W+:TILE_W]), .A_DLY(1'b1),
          .A_DOUT(dout[t*TILE_W+:TILE_W]), .A_BM(mask[t*TILE_W+:TILE_W]),
          .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0)
        );
      end else if (DEPTH <= 64) begin : g_64
        logic [5:0] addr;

        assign addr = 6'(addr_i);

        RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK(clk_i), .A_MEN(req_i), .A_WEN(req_i & we_i), .A_REN(req_i & ~we_i),
          .A_ADDR(addr), .A_DIN(din[t*TILE_W+:TILE_W]), .A_DLY(1'b1),
          .A_DOUT(dout[t*TILE_W+:TILE_W]), .A_BM(mask[t*TILE_W+:TILE_W]),
          .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0)
        );
      end else begin : g_256
        RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK(clk_i), .A_MEN(req_i), .A_WEN(req_i & we_i), .A_REN(req_i & ~we_i),
          .A_ADDR(addr_i), .A_DIN(din[t*TILE_W+:TILE_W]), .A_DLY(1'b1),
          .A_DOUT(dout[t*TILE_W+:TILE_W]), .A_BM(mask[t*TILE_W+:TILE_W]),
          .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0)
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
      if (req_i && we_i) begin
        mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  initial begin
    assert (BITS <= 4096 || DEPTH <= 64 || DEPTH inside {256, 512, 1024, 2048})
      else $error("lmk_ram_sp: no macro of depth %0d", DEPTH);
  end

endmodule
