// Carrier wipe-off and code tap signs of one sample.
module lmk_corr_lane
  import lmk_pkg::*;
  import lmk_corr_pkg::*;
(
    input  iq_t                       sample_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  corr_lane_t                lane_i,    // taps, carrier index and wipe only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [CODE_WIN-1:0] window_i,
    output corr_rot_t                 rot_o
);

  `include "lmk_assert.svh"

  logic signed [TRIG_W-1:0] cos_value;
  logic signed [TRIG_W-1:0] sin_value;
  logic signed [ ROT_W-1:0] i_cos;
  logic signed [ ROT_W-1:0] q_sin;
  logic signed [ ROT_W-1:0] q_cos;
  logic signed [ ROT_W-1:0] i_sin;

  lmk_corr_table u_table (
      .index_i(lane_i.carr_index),
      .cos_o  (cos_value),
      .sin_o  (sin_value)
  );

  // ROTATION
  assign i_cos = ROT_W'(sample_i.i) * ROT_W'(cos_value);
  assign q_sin = ROT_W'(sample_i.q) * ROT_W'(sin_value);
  assign q_cos = ROT_W'(sample_i.q) * ROT_W'(cos_value);
  assign i_sin = ROT_W'(sample_i.i) * ROT_W'(sin_value);

  // The meander wipe flips all three tap signs instead of negating the sample.
  always_comb begin
    rot_o.i = i_cos + q_sin;
    rot_o.q = q_cos - i_sin;
    rot_o.neg_e = window_i[lane_i.tap_e] ^ lane_i.negate;
    rot_o.neg_p = window_i[lane_i.tap_p] ^ lane_i.negate;
    rot_o.neg_l = window_i[lane_i.tap_l] ^ lane_i.negate;
  end

endmodule
