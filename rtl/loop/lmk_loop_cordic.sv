// Unrolled CORDIC for vectoring and rotation, one operation issued per cycle.
module lmk_loop_cordic
  import lmk_loop_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic                          rotate_i,  // 0 vectoring, 1 rotation
    input  logic signed [CORDIC_XY_W-1:0] x_i,
    input  logic signed [CORDIC_XY_W-1:0] y_i,
    input  logic signed [ CORDIC_Z_W-1:0] z_i,
    output logic                          valid_o,
    output logic signed [CORDIC_XY_W-1:0] x_o,
    output logic signed [CORDIC_XY_W-1:0] y_o,
    output logic signed [ CORDIC_Z_W-1:0] z_o
);

  `include "lmk_assert.svh"

  logic                          valid_q [CORDIC_ITER+1];
  logic                          rotate_q[CORDIC_ITER+1];
  logic                          zero_q  [CORDIC_ITER+1];
  logic signed [CORDIC_XY_W-1:0] x_q     [CORDIC_ITER+1];
  logic signed [CORDIC_XY_W-1:0] y_q     [CORDIC_ITER+1];
  logic signed [ CORDIC_Z_W-1:0] z_q     [CORDIC_ITER+1];

  // PRE-STEP
  // Vectoring negates a left half-plane input, so the angle is the two-quadrant arctangent.
  logic                          flip;

  assign flip = !rotate_i && x_i[CORDIC_XY_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rotate_q[0] <= rotate_i;
    zero_q[0]   <= !rotate_i && (x_i == '0) && (y_i == '0);
    x_q[0]      <= flip ? -x_i : x_i;
    y_q[0]      <= flip ? -y_i : y_i;
    z_q[0]      <= rotate_i ? z_i : '0;
  end

  // ITERATIONS
  for (genvar i = 0; i < CORDIC_ITER; i++) begin : g_iter
    logic signed [CORDIC_XY_W-1:0] x_shift;
    logic signed [CORDIC_XY_W-1:0] y_shift;
    logic signed [ CORDIC_Z_W-1:0] angle;
    logic                          up;

    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;
    assign angle = cordic_atan(i);
    assign up = rotate_q[i] ? !z_q[i][CORDIC_Z_W-1] : y_q[i][CORDIC_XY_W-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1] <= valid_q[i];
      end
    end

    // Rotation turns counterclockwise while z is not negative. Vectoring turns the same way while
    // y is negative, which drives y toward zero from below.
    always_ff @(posedge clk_i) begin
      rotate_q[i+1] <= rotate_q[i];
      zero_q[i+1]   <= zero_q[i];
      if (up) begin
        x_q[i+1] <= x_q[i] - y_shift;
        y_q[i+1] <= y_q[i] + x_shift;
        z_q[i+1] <= z_q[i] - angle;
      end else begin
        x_q[i+1] <= x_q[i] + y_shift;
        y_q[i+1] <= y_q[i] - x_shift;
        z_q[i+1] <= z_q[i] + angle;
      end
    end
  end

  assign valid_o = valid_q[CORDIC_LAT-1];
  assign x_o = x_q[CORDIC_ITER];
  assign y_o = y_q[CORDIC_ITER];
  assign z_o = zero_q[CORDIC_ITER] ? '0 : z_q[CORDIC_ITER];

  `LMK_ASSERT_KNOWN(CordicValidKnown, valid_o, clk_i, rst_ni)

endmodule
