// Pipelined signed multiplier built from four half-width products.
module lmk_loop_mul
  import lmk_loop_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic signed [ MUL_W-1:0] a_i,
    input  logic signed [ MUL_W-1:0] b_i,
    output logic                     valid_o,
    output logic signed [PROD_W-1:0] p_o
);

  `include "lmk_assert.svh"

  localparam int unsigned HALF_W = MUL_W / 2;

  logic signed [  MUL_W-1:0] a_q;
  logic signed [  MUL_W-1:0] b_q;
  logic signed [  MUL_W-1:0] high_high_q;
  logic signed [  MUL_W+1:0] high_low_q;
  logic signed [  MUL_W+1:0] low_high_q;
  logic        [  MUL_W-1:0] low_low_q;
  logic signed [ PROD_W-1:0] outer_q;
  logic signed [  MUL_W+2:0] cross_q;
  logic signed [ PROD_W-1:0] p_q;
  logic        [MUL_LAT-1:0] valid_q;

  // OPERAND SPLIT
  // The high halves are signed and the low halves unsigned, so a = a_high 2^17 + a_low.
  logic signed [ HALF_W-1:0] a_high;
  logic signed [ HALF_W-1:0] b_high;
  logic signed [   HALF_W:0] a_low;
  logic signed [   HALF_W:0] b_low;

  assign a_high = a_q[MUL_W-1:HALF_W];
  assign b_high = b_q[MUL_W-1:HALF_W];
  assign a_low  = {1'b0, a_q[HALF_W-1:0]};
  assign b_low  = {1'b0, b_q[HALF_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MUL_LAT-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;

    // PARTIAL PRODUCTS
    high_high_q <= a_high * b_high;
    high_low_q <= a_high * b_low;
    low_high_q <= a_low * b_high;
    low_low_q <= MUL_W'(a_low * b_low);

    // SUMS
    outer_q <= (PROD_W'(high_high_q) <<< MUL_W) + PROD_W'({1'b0, low_low_q});
    cross_q <= (MUL_W + 3)'(high_low_q) + (MUL_W + 3)'(low_high_q);

    p_q <= outer_q + (PROD_W'(cross_q) <<< HALF_W);
  end

  assign valid_o = valid_q[MUL_LAT-1];
  assign p_o = p_q;

  `LMK_ASSERT_KNOWN(MulValidKnown, valid_o, clk_i, rst_ni)

endmodule
