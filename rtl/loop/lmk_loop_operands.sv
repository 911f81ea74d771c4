// Operands of the shared multiplier and CORDIC on the fixed dump schedule, and the prompt products.
module lmk_loop_operands
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_loop_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   active_i,        // a dump is in progress
    input  logic                 [JOB_CYCLE_W-1:0] cycle_i,
    input  loop_profile_t                          profile_i,
    input  band_e                                  band_i,
    input  logic signed          [     FDMA_W-1:0] fdma_i,
    input  logic signed          [     NORM_W-1:0] prev_i_i,        // PP of the slot's state
    input  logic signed          [     NORM_W-1:0] prev_q_i,
    input  logic signed [2:0]    [     NORM_W-1:0] norm_i_i,        // early, prompt, late
    input  logic signed [2:0]    [     NORM_W-1:0] norm_q_i,
    input  logic signed          [     PROD_W-1:0] product_i,
    input  logic signed          [ PLL_DISC_W-1:0] pll_disc_i,
    input  logic signed          [ FLL_DISC_W-1:0] fll_disc_i,
    input  logic signed          [ DLL_DISC_W-1:0] dll_disc_i,
    input  logic signed          [CORDIC_XY_W-1:0] mag_early_i,
    input  logic signed          [CORDIC_XY_W-1:0] mag_late_i,
    input  logic signed          [ CORDIC_Z_W-1:0] theta_i,
    input  logic signed          [       FRAC_W:0] delta_i,
    input  logic signed          [        LOG_W:0] log_ratio_i,
    input  logic                 [CODE_FRAC_W-1:0] code_frac_i,
    input  logic                 [  SAMPLES_W-1:0] samples_i,
    input  logic signed          [      MUL_W-1:0] change_i_i,      // prompt change D
    input  logic signed          [      MUL_W-1:0] change_q_i,
    output logic                                   mul_valid_o,
    output logic signed          [      MUL_W-1:0] mul_a_o,
    output logic signed          [      MUL_W-1:0] mul_b_o,
    output logic                                   cordic_valid_o,
    output logic                                   cordic_rotate_o,
    output logic signed          [CORDIC_XY_W-1:0] cordic_x_o,
    output logic signed          [CORDIC_XY_W-1:0] cordic_y_o,
    output logic signed          [ CORDIC_Z_W-1:0] cordic_z_o,
    output logic signed          [      MUL_W-1:0] dot_o             // PP.I PN.I + PP.Q PN.Q from cycle 13
);

  localparam int unsigned TAP_E = 0;
  localparam int unsigned TAP_P = 1;
  localparam int unsigned TAP_L = 2;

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
    mul_valid_o = active_i;
    mul_a_o = '0;
    mul_b_o = '0;
    unique case (cycle_i)
      JOB_CYCLE_W'(5): begin
        mul_a_o = prev_i;
        mul_b_o = prompt_q;
      end
      JOB_CYCLE_W'(6): begin
        mul_a_o = prev_q;
        mul_b_o = prompt_i;
      end
      JOB_CYCLE_W'(7): begin
        mul_a_o = prev_i;
        mul_b_o = prompt_i;
      end
      JOB_CYCLE_W'(8): begin
        mul_a_o = prev_q;
        mul_b_o = prompt_q;
      end
      JOB_CYCLE_W'(9): begin
        mul_a_o = prompt_i;
        mul_b_o = prompt_i;
      end
      JOB_CYCLE_W'(10): begin
        mul_a_o = prompt_q;
        mul_b_o = prompt_q;
      end
      JOB_CYCLE_W'(14): begin
        mul_a_o = change_i_i;
        mul_b_o = change_i_i;
      end
      JOB_CYCLE_W'(15): begin
        mul_a_o = change_q_i;
        mul_b_o = change_q_i;
      end
      JOB_CYCLE_W'(24): begin
        mul_a_o = MUL_W'({1'b0, profile_i.pll_k[0]});
        mul_b_o = MUL_W'(pll_disc_i);
      end
      JOB_CYCLE_W'(25): begin
        mul_a_o = MUL_W'({1'b0, profile_i.pll_k[1]});
        mul_b_o = MUL_W'(pll_disc_i);
      end
      JOB_CYCLE_W'(26): begin
        mul_a_o = MUL_W'({1'b0, profile_i.pll_k[2]});
        mul_b_o = MUL_W'(pll_disc_i);
      end
      JOB_CYCLE_W'(31): begin
        mul_a_o = MUL_W'({1'b0, profile_i.fll_k[0]});
        mul_b_o = MUL_W'(fll_disc_i);
      end
      JOB_CYCLE_W'(32): begin
        mul_a_o = MUL_W'({1'b0, profile_i.fll_k[1]});
        mul_b_o = MUL_W'(fll_disc_i);
      end
      JOB_CYCLE_W'(42): begin
        mul_a_o = MUL_W'({1'b0, aid_ratio(band_i, fdma_i)});
        mul_b_o = MUL_W'(delta_i);
      end
      JOB_CYCLE_W'(44): begin
        mul_a_o = MUL_W'(log_ratio_i);
        mul_b_o = MUL_W'(DB_PER_LOG2);
      end
      JOB_CYCLE_W'(61): begin
        mul_a_o = MUL_W'({1'b0, profile_i.dll_k});
        mul_b_o = MUL_W'(dll_disc_i);
      end
      JOB_CYCLE_W'(67): begin
        mul_a_o = MUL_W'({1'b0, code_frac_i});
        mul_b_o = MUL_W'({1'b0, samples_i});
      end
      default: mul_valid_o = 1'b0;
    endcase
  end

  always_comb begin
    cordic_valid_o = active_i;
    cordic_rotate_o = 1'b0;
    cordic_x_o = '0;
    cordic_y_o = '0;
    cordic_z_o = '0;
    unique case (cycle_i)
      JOB_CYCLE_W'(5): begin
        cordic_x_o = CORDIC_XY_W'($signed(norm_i_i[TAP_P])) <<< 2;
        cordic_y_o = CORDIC_XY_W'($signed(norm_q_i[TAP_P])) <<< 2;
      end
      JOB_CYCLE_W'(6): begin
        cordic_x_o = CORDIC_XY_W'($signed(norm_i_i[TAP_E])) <<< 2;
        cordic_y_o = CORDIC_XY_W'($signed(norm_q_i[TAP_E])) <<< 2;
      end
      JOB_CYCLE_W'(7): begin
        cordic_x_o = CORDIC_XY_W'($signed(norm_i_i[TAP_L])) <<< 2;
        cordic_y_o = CORDIC_XY_W'($signed(norm_q_i[TAP_L])) <<< 2;
      end
      JOB_CYCLE_W'(13): begin
        cordic_x_o = CORDIC_XY_W'(dot_q >>> 14);
        cordic_y_o = CORDIC_XY_W'(cross_q >>> 14);
      end
      JOB_CYCLE_W'(25): begin
        cordic_x_o = mag_early_i >>> 2;
        cordic_y_o = mag_late_i >>> 2;
      end
      JOB_CYCLE_W'(43): begin
        cordic_rotate_o = 1'b1;
        cordic_x_o = CORDIC_XY_W'(ROT_INPUT);
        cordic_z_o = (theta_i <<< 1) - CORDIC_Z_W'(QUARTER);
      end
      default: cordic_valid_o = 1'b0;
    endcase
  end

  // PROMPT PRODUCTS
  logic signed [MUL_W-1:0] cross_part_q;
  logic signed [MUL_W-1:0] cross_q;
  logic signed [MUL_W-1:0] dot_part_q;
  logic signed [MUL_W-1:0] dot_q;

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 9)) cross_part_q <= MUL_W'(product_i);
      if (at_cycle(cycle_i, 10)) cross_q <= cross_part_q - MUL_W'(product_i);
      if (at_cycle(cycle_i, 11)) dot_part_q <= MUL_W'(product_i);
      if (at_cycle(cycle_i, 12)) dot_q <= dot_part_q + MUL_W'(product_i);
    end
  end

  assign dot_o = dot_q;

endmodule
