// Histogram bins of the AGC against a copy of the bin rule with the top-bin test at above 6.
module lmk_dfe_agc_bin_equiv
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       valid_i,
    input fe_sample_t sample_i,
    input dfe_cfg_t   cfg_i
);

  logic [HIST_BINS-1:0][HIST_W-1:0] hist;
  logic [   GAIN_W-1:0]             gain;

  lmk_dfe_agc u_agc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .sample_i(sample_i),
      .cfg_i   (cfg_i),
      .hist_o  (hist),
      .gain_o  (gain)
  );

  // MUTATED RULE
  function automatic logic [1:0] mutant_bin(input logic signed [FE_W-1:0] value);
    logic [FE_W-1:0] magnitude;
    magnitude = value[FE_W-1] ? FE_W'(-value) : FE_W'(value);
    if (magnitude > FE_W'(6)) begin
      mutant_bin = 2'd3;
    end else begin
      mutant_bin = magnitude[2:1];
    end
  endfunction

  // The bin of each rail is the only use of the rule, so equal bins give equal outputs.
  always_comb begin
    p_bin_i: assert (u_agc.bin_i == mutant_bin(sample_i.i));
    p_bin_q: assert (u_agc.bin_q == mutant_bin(sample_i.q));
  end

endmodule
