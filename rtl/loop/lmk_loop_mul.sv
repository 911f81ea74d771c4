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
  localparam int unsigned DIGIT_W = HALF_W + 1;  // a half as a signed value
  localparam int unsigned DIGITS = DIGIT_W / 2;  // radix-4 digits of a half
  localparam int unsigned ROW_W = HALF_W + 2;  // a half times a digit
  localparam int unsigned SUM_W = MUL_W + 2;
  localparam int unsigned MID_W = HALF_W + 2;  // three half-width terms and their carries
  localparam int unsigned PRODUCTS = 4;
  localparam int unsigned HIGH_HIGH = 0;
  localparam int unsigned HIGH_LOW = 1;
  localparam int unsigned LOW_HIGH = 2;
  localparam int unsigned LOW_LOW = 3;

  // PARTIAL PRODUCT ROWS
  // The rows of each half product are formed from the digits of the b half as the operands
  // arrive, so the product cycle only sums them. A negative digit leaves the row inverted and
  // its one in the row of carries.
  typedef logic [DIGITS-1:0][ROW_W-1:0] rows_t;

  function automatic rows_t booth_rows(input logic signed [DIGIT_W-1:0] x,
                                       input logic [DIGIT_W-1:0] y);
    rows_t rows;
    for (int j = 0; j < DIGITS; j++) begin
      logic below;
      logic one;
      logic two;
      logic [ROW_W-1:0] magnitude;
      below = (j == 0) ? 1'b0 : y[2*j-1];
      one = y[2*j] ^ below;
      two = (y[2*j+1] && !y[2*j] && !below) || (!y[2*j+1] && y[2*j] && below);
      magnitude = one ? ROW_W'(x) : (two ? ROW_W'(x) << 1 : '0);
      rows[j] = y[2*j+1] ? ~magnitude : magnitude;
    end
    return rows;
  endfunction

  function automatic logic [DIGIT_W-1:0] booth_carries(input logic [DIGIT_W-1:0] y);
    logic [DIGIT_W-1:0] carries;
    carries = '0;
    for (int j = 0; j < DIGITS; j++) begin
      carries[2*j] = y[2*j+1];
    end
    return carries;
  endfunction

  function automatic logic [SUM_W-1:0] booth_sum(input rows_t rows,
                                                 input logic [DIGIT_W-1:0] carries);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(carries);
    for (int j = 0; j < DIGITS; j++) begin
      sum = sum + (SUM_W'($signed(rows[j])) << (2 * j));
    end
    return sum;
  endfunction

  // OPERAND SPLIT
  // The high halves are signed and the low halves unsigned, so a = a_high 2^17 + a_low.
  logic signed [DIGIT_W-1:0] a_high;
  logic signed [DIGIT_W-1:0] b_high;
  logic signed [DIGIT_W-1:0] a_low;
  logic signed [DIGIT_W-1:0] b_low;

  assign a_high = DIGIT_W'($signed(a_i[MUL_W-1:HALF_W]));
  assign b_high = DIGIT_W'($signed(b_i[MUL_W-1:HALF_W]));
  assign a_low  = {1'b0, a_i[HALF_W-1:0]};
  assign b_low  = {1'b0, b_i[HALF_W-1:0]};

  rows_t       [PRODUCTS-1:0]              rows_q;
  logic        [PRODUCTS-1:0][DIGIT_W-1:0] carries_q;
  logic signed [   MUL_W-1:0]              high_high_q;
  logic signed [   MUL_W+1:0]              high_low_q;
  logic signed [   MUL_W+1:0]              low_high_q;
  logic        [   MUL_W-1:0]              low_low_q;
  logic        [   MUL_W-1:0]              high_q;       // product bits 67 to 34, middle carry aside
  logic        [   MID_W-1:0]              mid_q;        // bits 33 to 17 and the carry into bit 34
  logic        [  HALF_W-1:0]              bottom_q;     // bits 16 to 0
  logic signed [  PROD_W-1:0]              p_q;
  logic        [ MUL_LAT-1:0]              valid_q;

  // COLUMN SPLIT
  // Each cross product is cut at bit 17, so the middle column sums three 17-bit terms and only
  // its carry reaches the high column.
  logic [MUL_W-1:0] high_low_top;
  logic [MUL_W-1:0] low_high_top;

  assign high_low_top = MUL_W'(high_low_q >>> HALF_W);
  assign low_high_top = MUL_W'(low_high_q >>> HALF_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MUL_LAT-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    // ROWS
    rows_q[HIGH_HIGH] <= booth_rows(a_high, b_high);
    rows_q[HIGH_LOW] <= booth_rows(a_high, b_low);
    rows_q[LOW_HIGH] <= booth_rows(a_low, b_high);
    rows_q[LOW_LOW] <= booth_rows(a_low, b_low);
    carries_q[HIGH_HIGH] <= booth_carries(b_high);
    carries_q[HIGH_LOW] <= booth_carries(b_low);
    carries_q[LOW_HIGH] <= booth_carries(b_high);
    carries_q[LOW_LOW] <= booth_carries(b_low);

    // PARTIAL PRODUCTS
    high_high_q <= MUL_W'(booth_sum(rows_q[HIGH_HIGH], carries_q[HIGH_HIGH]));
    high_low_q <= booth_sum(rows_q[HIGH_LOW], carries_q[HIGH_LOW]);
    low_high_q <= booth_sum(rows_q[LOW_HIGH], carries_q[LOW_HIGH]);
    low_low_q <= MUL_W'(booth_sum(rows_q[LOW_LOW], carries_q[LOW_LOW]));

    // COLUMN SUMS
    high_q <= MUL_W'(high_high_q) + high_low_top + low_high_top;
    mid_q <= MID_W'(low_low_q[MUL_W-1:HALF_W]) + MID_W'(high_low_q[HALF_W-1:0])
           + MID_W'(low_high_q[HALF_W-1:0]);
    bottom_q <= low_low_q[HALF_W-1:0];

    // CARRY OF THE MIDDLE COLUMN
    p_q <= {high_q + MUL_W'(mid_q[MID_W-1:HALF_W]), mid_q[HALF_W-1:0], bottom_q};
  end

  assign valid_o = valid_q[MUL_LAT-1];
  assign p_o = p_q;

  `LMK_ASSERT_KNOWN(MulValidKnown, valid_o, clk_i, rst_ni)

endmodule
