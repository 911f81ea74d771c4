// The code generator's window against one formed with the taps of a mutated default tap pair.
module lmk_cgen_taps_equiv
  import lmk_pkg::*;
  import lmk_cgen_jump_pkg::*;
#(
    parameter int unsigned TAP_W = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [     PRN_W-1:0] prn_i,       // granted PRN
    input logic [   2*TAP_W-1:0] taps_i,      // its taps
    input logic [           3:0] prn_ok_i,    // per stage
    input logic [3:0][TAP_W-1:0] tap_a_i,
    input logic [3:0][TAP_W-1:0] tap_b_i,
    input band_e                 band_i,      // last stage
    input logic [  CODE_WIN-1:0] g1_bits_i,
    input logic [  CODE_WIN-1:0] glo_bits_i,
    input logic [G2_SEQ_LEN-1:0] g2_seq_i,
    input logic [  CODE_WIN-1:0] window_i
);

  // The first cycle is in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // MUTATED TAPS
  // The listed PRNs keep their pairs, and every other PRN takes the mutated default.
  logic [2*TAP_W-1:0] mutant_taps;

  assign mutant_taps = ((prn_i >= PRN_W'(1)) && (prn_i <= PRN_W'(37))) ? taps_i : {4'd2, 4'd1};

  // The mutated taps travel beside the stages, reset as the stages are.
  logic [3:0][2*TAP_W-1:0] taps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_q <= '0;
    end else begin
      taps_q <= {taps_q[2:0], mutant_taps};
    end
  end

  // WINDOW WITH THE MUTATED TAPS
  logic [CODE_WIN-1:0] mutant_window;

  always_comb begin
    if (band_i == BAND_GLO) begin
      mutant_window = glo_bits_i;
    end else if (prn_ok_i[3]) begin
      mutant_window = g1_bits_i
          ^ CODE_WIN'(g2_seq_i >> (TAP_W'(GPS_STAGES) - taps_q[3][2*TAP_W-1:TAP_W]))
          ^ CODE_WIN'(g2_seq_i >> (TAP_W'(GPS_STAGES) - taps_q[3][TAP_W-1:0]));
    end else begin
      mutant_window = '0;
    end
  end

  // The window is the only use of the taps, so an equal window gives equal responses.
  always_comb begin
    if (rst_ni) begin
      p_window: assert (window_i == mutant_window);
    end
    l_taps_0: assert (!rst_ni || !prn_ok_i[0] || ({tap_a_i[0], tap_b_i[0]} == taps_q[0]));
    l_taps_1: assert (!rst_ni || !prn_ok_i[1] || ({tap_a_i[1], tap_b_i[1]} == taps_q[1]));
    l_taps_2: assert (!rst_ni || !prn_ok_i[2] || ({tap_a_i[2], tap_b_i[2]} == taps_q[2]));
    l_taps_3: assert (!rst_ni || !prn_ok_i[3] || ({tap_a_i[3], tap_b_i[3]} == taps_q[3]));
  end

endmodule

module lmk_cgen_taps_bind;
  bind lmk_cgen lmk_cgen_taps_equiv u_taps_equiv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prn_i     (granted_prn),
      .taps_i    (granted_taps),
      .prn_ok_i  ({info_q[3].prn_ok, info_q[2].prn_ok, info_q[1].prn_ok, info_q[0].prn_ok}),
      .tap_a_i   ({info_q[3].tap_a, info_q[2].tap_a, info_q[1].tap_a, info_q[0].tap_a}),
      .tap_b_i   ({info_q[3].tap_b, info_q[2].tap_b, info_q[1].tap_b, info_q[0].tap_b}),
      .band_i    (info_q[3].band),
      .g1_bits_i (g1_bits),
      .glo_bits_i(glo_bits),
      .g2_seq_i  (g2_seq),
      .window_i  (window_d)
  );
endmodule
