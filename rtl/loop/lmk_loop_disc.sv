// Discriminators of one dump and the operands of the shared multiplier and CORDIC on its schedule.
module lmk_loop_disc
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,  // a dump is in progress
    input logic [JOB_CYCLE_W-1:0] cycle_i,
    input logic [2:0][31:0] pll_k_i,  // gains of the dump's profile
    input logic [1:0][31:0] fll_k_i,
    input logic [31:0] dll_k_i,
    input band_e band_i,
    input logic signed [FDMA_W-1:0] fdma_i,
    input logic signed [NORM_W-1:0] prev_i_i,  // PP of the slot's state
    input logic signed [NORM_W-1:0] prev_q_i,
    input logic signed [2:0][NORM_W-1:0] norm_i_i,  // early, prompt, late
    input logic signed [2:0][NORM_W-1:0] norm_q_i,
    input logic signed [FRAC_W:0] delta_i,
    input logic signed [LOG_W:0] log_ratio_i,
    input logic [CODE_FRAC_W-1:0] code_frac_i,
    input logic [SAMPLES_W-1:0] samples_i,
    input logic signed [MUL_W-1:0] change_i_i,  // prompt change D
    input logic signed [MUL_W-1:0] change_q_i,
    input logic signed [MUL_W-1:0] mag_change_i,  // change of the prompt magnitude DA
    input logic [MAG_P_W-1:0] mag_last_i,  // PM of the state
    input logic signed [LOG_W:0] power_ratio_i,
    input logic signed [MUL_W-1:0] aid_age_i,  // sat_32(age), q and RR of the aiding
    input logic signed [MUL_W-1:0] aid_scaled_age_i,
    input logic signed [MUL_W-1:0] aid_rate_i,
    input logic signed [ANGLE_W-1:0] prev_angle_i,  // EP, K, S2 and DF of the state
    input logic signed [AMB_W-1:0] amb_i,
    input logic signed [STEP_W-1:0] step_before_i,
    input logic signed [FLL_DISC_W-1:0] fll_disc_last_i,
    input logic pulled_i,
    input logic ambiguity_i,  // the ambiguity count applies
    input logic [LEN_W-1:0] length_i,  // n
    input logic pair_zero_i,
    output logic signed [PROD_W-1:0] product_o,
    output logic signed [MUL_W-1:0] dot_o,  // PP.I PN.I + PP.Q PN.Q from cycle 13
    output logic signed [ANGLE_W-1:0] angle_o,  // ep
    output logic [MAG_P_W-1:0] mag_o,  // mP
    output logic signed [AMB_W-1:0] amb_o,
    output logic signed [PLL_DISC_W-1:0] pll_disc_o,
    output logic signed [FLL_DISC_W-1:0] fll_disc_o,
    output logic signed [DLL_DISC_W-1:0] dll_disc_o
);

  `include "lmk_assert.svh"

  localparam int unsigned TAP_E = 0;
  localparam int unsigned TAP_P = 1;
  localparam int unsigned TAP_L = 2;
  localparam logic signed [FLL_DISC_W-1:0] WIDE = FLL_DISC_W'(EIGHTH);  // signed, for the compares
  localparam logic signed [FLL_DISC_W-1:0] TURN_HALF = FLL_DISC_W'(HALF);

  // PROMPT PRODUCTS, PP x PN
  logic signed [      MUL_W-1:0] cross_part_q;
  logic signed [      MUL_W-1:0] cross_q;
  logic signed [      MUL_W-1:0] dot_part_q;
  logic signed [      MUL_W-1:0] dot_q;

  // SHARED CORDIC AND MULTIPLIER
  logic                          cordic_valid;
  logic                          cordic_rotate;
  logic signed [CORDIC_XY_W-1:0] cordic_x;
  logic signed [CORDIC_XY_W-1:0] cordic_y;
  logic signed [ CORDIC_Z_W-1:0] cordic_z;
  logic                          cordic_valid_out;
  logic signed [CORDIC_XY_W-1:0] cordic_x_out;
  logic signed [CORDIC_XY_W-1:0] cordic_y_out;
  logic signed [ CORDIC_Z_W-1:0] cordic_z_out;
  logic                          mul_valid;
  logic signed [      MUL_W-1:0] mul_a;
  logic signed [      MUL_W-1:0] mul_b;
  logic                          mul_valid_out;
  logic signed [     PROD_W-1:0] product;

  lmk_loop_cordic u_cordic (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (cordic_valid),
      .rotate_i(cordic_rotate),
      .x_i     (cordic_x),
      .y_i     (cordic_y),
      .z_i     (cordic_z),
      .valid_o (cordic_valid_out),
      .x_o     (cordic_x_out),
      .y_o     (cordic_y_out),
      .z_o     (cordic_z_out)
  );

  lmk_loop_mul u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .valid_o(mul_valid_out),
      .p_o    (product)
  );

  // DISCRIMINATOR REGISTERS
  logic signed [    ANGLE_W-1:0] angle_q;
  logic        [    MAG_P_W-1:0] mag_q;
  logic signed [CORDIC_XY_W-1:0] mag_early_q;
  logic signed [CORDIC_XY_W-1:0] mag_late_q;
  logic signed [      AMB_W-1:0] amb_q;
  logic signed [ PLL_DISC_W-1:0] pll_disc_q;
  logic signed [ FLL_DISC_W-1:0] fll_disc_q;
  logic signed [ CORDIC_Z_W-1:0] theta_q;
  logic signed [ DLL_DISC_W-1:0] dll_disc_q;

  // MULTIPLIER AND CORDIC OPERANDS
  logic signed [      MUL_W-1:0] prev_i;
  logic signed [      MUL_W-1:0] prev_q;
  logic signed [      MUL_W-1:0] prompt_i;
  logic signed [      MUL_W-1:0] prompt_q;

  assign prev_i   = MUL_W'(prev_i_i);
  assign prev_q   = MUL_W'(prev_q_i);
  assign prompt_i = MUL_W'($signed(norm_i_i[TAP_P]));
  assign prompt_q = MUL_W'($signed(norm_q_i[TAP_P]));

  always_comb begin
    mul_valid = active_i;
    mul_a = '0;
    mul_b = '0;
    unique case (cycle_i)
      JOB_CYCLE_W'(5): begin
        mul_a = prev_i;
        mul_b = prompt_q;
      end
      JOB_CYCLE_W'(6): begin
        mul_a = prev_q;
        mul_b = prompt_i;
      end
      JOB_CYCLE_W'(7): begin
        mul_a = prev_i;
        mul_b = prompt_i;
      end
      JOB_CYCLE_W'(8): begin
        mul_a = prev_q;
        mul_b = prompt_q;
      end
      JOB_CYCLE_W'(9): begin
        mul_a = aid_age_i;
        mul_b = MUL_W'(AID_SCALE);
      end
      JOB_CYCLE_W'(14): begin
        mul_a = change_i_i;
        mul_b = change_i_i;
      end
      JOB_CYCLE_W'(15): begin
        mul_a = change_q_i;
        mul_b = change_q_i;
      end
      JOB_CYCLE_W'(16): begin
        mul_a = aid_rate_i;
        mul_b = aid_scaled_age_i;
      end
      JOB_CYCLE_W'(23): begin
        mul_a = MUL_W'(mag_q);
        mul_b = MUL_W'(mag_last_i);
      end
      JOB_CYCLE_W'(24): begin
        mul_a = MUL_W'({1'b0, pll_k_i[0]});
        mul_b = MUL_W'(pll_disc_q);
      end
      JOB_CYCLE_W'(25): begin
        mul_a = MUL_W'({1'b0, pll_k_i[1]});
        mul_b = MUL_W'(pll_disc_q);
      end
      JOB_CYCLE_W'(26): begin
        mul_a = MUL_W'({1'b0, pll_k_i[2]});
        mul_b = MUL_W'(pll_disc_q);
      end
      JOB_CYCLE_W'(28): begin
        mul_a = mag_change_i;
        mul_b = mag_change_i;
      end
      // The second FLL gain goes first, because A needs its product a cycle before F needs the first.
      JOB_CYCLE_W'(31): begin
        mul_a = MUL_W'({1'b0, fll_k_i[1]});
        mul_b = MUL_W'(fll_disc_q);
      end
      JOB_CYCLE_W'(32): begin
        mul_a = MUL_W'({1'b0, fll_k_i[0]});
        mul_b = MUL_W'(fll_disc_q);
      end
      JOB_CYCLE_W'(44): begin
        mul_a = MUL_W'({1'b0, aid_ratio(band_i, fdma_i)});
        mul_b = MUL_W'(delta_i);
      end
      JOB_CYCLE_W'(45): begin
        mul_a = MUL_W'(log_ratio_i);
        mul_b = MUL_W'(DB_PER_LOG2);
      end
      JOB_CYCLE_W'(46): begin
        mul_a = MUL_W'(power_ratio_i);
        mul_b = MUL_W'(DB_PER_LOG2);
      end
      JOB_CYCLE_W'(61): begin
        mul_a = MUL_W'({1'b0, dll_k_i});
        mul_b = MUL_W'(dll_disc_q);
      end
      JOB_CYCLE_W'(67): begin
        mul_a = MUL_W'({1'b0, code_frac_i});
        mul_b = MUL_W'({1'b0, samples_i});
      end
      default: mul_valid = 1'b0;
    endcase
  end

  always_comb begin
    cordic_valid = active_i;
    cordic_rotate = 1'b0;
    cordic_x = '0;
    cordic_y = '0;
    cordic_z = '0;
    unique case (cycle_i)
      JOB_CYCLE_W'(5): begin
        cordic_x = CORDIC_XY_W'($signed(norm_i_i[TAP_P])) <<< 2;
        cordic_y = CORDIC_XY_W'($signed(norm_q_i[TAP_P])) <<< 2;
      end
      JOB_CYCLE_W'(6): begin
        cordic_x = CORDIC_XY_W'($signed(norm_i_i[TAP_E])) <<< 2;
        cordic_y = CORDIC_XY_W'($signed(norm_q_i[TAP_E])) <<< 2;
      end
      JOB_CYCLE_W'(7): begin
        cordic_x = CORDIC_XY_W'($signed(norm_i_i[TAP_L])) <<< 2;
        cordic_y = CORDIC_XY_W'($signed(norm_q_i[TAP_L])) <<< 2;
      end
      JOB_CYCLE_W'(13): begin
        cordic_x = CORDIC_XY_W'(dot_q >>> 14);
        cordic_y = CORDIC_XY_W'(cross_q >>> 14);
      end
      JOB_CYCLE_W'(25): begin
        cordic_x = mag_early_q >>> 2;
        cordic_y = mag_late_q >>> 2;
      end
      JOB_CYCLE_W'(43): begin
        cordic_rotate = 1'b1;
        cordic_x = CORDIC_XY_W'(ROT_INPUT);
        cordic_z = (theta_q <<< 1) - CORDIC_Z_W'(QUARTER);
      end
      default: cordic_valid = 1'b0;
    endcase
  end

  // PROMPT PRODUCTS
  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 9)) cross_part_q <= MUL_W'(product);
      if (at_cycle(cycle_i, 10)) cross_q <= cross_part_q - MUL_W'(product);
      if (at_cycle(cycle_i, 11)) dot_part_q <= MUL_W'(product);
      if (at_cycle(cycle_i, 12)) dot_q <= dot_part_q + MUL_W'(product);
    end
  end

  // DISCRIMINATORS
  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 22)) begin
        angle_q <= ANGLE_W'(cordic_z_out);
        mag_q   <= MAG_P_W'(cordic_x_out >>> 3);
      end
      if (at_cycle(cycle_i, 23)) begin
        logic signed [ANGLE_W+2:0] diff;
        logic signed [        3:0] count;
        logic signed [  AMB_W+1:0] amb;
        mag_early_q <= cordic_x_out;
        diff = (ANGLE_W + 3)'(angle_q) - (ANGLE_W + 3)'(prev_angle_i)
             + ((ANGLE_W + 3)'(step_before_i) <<< 4);
        count = 4'((diff + (ANGLE_W + 3)'(QUARTER)) >>> 19);
        amb = (AMB_W + 2)'(amb_i) - (AMB_W + 2)'(count);
        if (!ambiguity_i) begin
          amb = '0;
        end else if (amb > (AMB_W + 2)'(31)) begin
          amb = (AMB_W + 2)'(31);
        end else if (amb < -(AMB_W + 2)'(32)) begin
          amb = -(AMB_W + 2)'(32);
        end
        amb_q      <= AMB_W'(amb);
        pll_disc_q <= (PLL_DISC_W'(amb) <<< 19) + PLL_DISC_W'(angle_q);
      end
      if (at_cycle(cycle_i, 24)) mag_late_q <= cordic_x_out;
      // Four-quadrant angle in 1 ms pull-in, for an error of an eighth cycle or more in this
      // reading and the last
      if (at_cycle(cycle_i, 30)) begin
        logic signed [FLL_DISC_W-1:0] angle;
        logic                         wide;
        logic                         wide_before;
        angle = FLL_DISC_W'(cordic_z_out);
        wide = (angle >= WIDE) || (angle <= -WIDE);
        wide_before = (fll_disc_last_i >= WIDE) || (fll_disc_last_i <= -WIDE);
        if ((length_i == LEN_W'(1)) && !pulled_i && dot_q[MUL_W-1] && wide && wide_before) begin
          angle = (angle > 0) ? angle - TURN_HALF : angle + TURN_HALF;
        end
        fll_disc_q <= angle + (FLL_DISC_W'(step_before_i) <<< 4);
      end
      if (at_cycle(cycle_i, 42)) theta_q <= cordic_z_out;
      if (at_cycle(cycle_i, 60)) dll_disc_q <= pair_zero_i ? '0 : -DLL_DISC_W'(cordic_y_out);
    end
  end

  assign product_o = product;
  assign dot_o = dot_q;
  assign angle_o = angle_q;
  assign mag_o = mag_q;
  assign amb_o = amb_q;
  assign pll_disc_o = pll_disc_q;
  assign fll_disc_o = fll_disc_q;
  assign dll_disc_o = dll_disc_q;

  // ASSERTIONS
  `LMK_ASSERT(CordicResultOnSchedule, active_i && (at_cycle(cycle_i, 22) || at_cycle(cycle_i, 30
                                      ) || at_cycle(cycle_i, 42) || at_cycle(cycle_i, 60
                                      )) |-> cordic_valid_out, clk_i, rst_ni)
  `LMK_ASSERT(ProductOnSchedule, active_i && (at_cycle(cycle_i, 13) || at_cycle(cycle_i, 20
                                 ) || at_cycle(cycle_i, 28) || at_cycle(cycle_i, 48
                                 ) || at_cycle(cycle_i, 49
                                 ) || at_cycle(cycle_i, 50) || at_cycle(cycle_i, 65
                                 ) || at_cycle(cycle_i, 71)) |-> mul_valid_out, clk_i, rst_ni)
  `LMK_ASSERT(MagnitudeFits, active_i && at_cycle(cycle_i, 22
                             ) |-> (cordic_x_out >= 0) && (cordic_x_out < (1 <<< (MAG_P_W + 3))),
              clk_i, rst_ni)
  `LMK_ASSERT(DllOutputInRange, active_i && at_cycle(cycle_i, 60
                                ) |-> (cordic_y_out < 20'sd33000) && (cordic_y_out > -20'sd33000),
              clk_i, rst_ni)

endmodule
