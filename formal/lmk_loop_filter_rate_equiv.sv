// The filter's carrier rate clamp against a copy that clamps from the top value itself.
module lmk_loop_filter_rate_equiv
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input logic                           clk_i,
    input logic                           active_i,
    input logic         [JOB_CYCLE_W-1:0] cycle_i,
    input band_e                          band_i,
    input logic signed  [    INTEG_W-1:0] freq_out,
    input logic signed  [     FRAC_W-1:0] carr_out_q
);

  // MUTATED RULE
  function automatic logic signed [FRAC_W-1:0] mutant_rate(input logic signed [INTEG_W-1:0] freq,
                                                           input band_e band);
    logic signed [INTEG_W-1:0] rate;
    rate = freq >>> (16 + int'(band));
    if (rate >= INTEG_W'(32'sh7fffffff)) begin
      mutant_rate = 32'sh7fffffff;
    end else if (rate < INTEG_W'(-33'sh80000000)) begin
      mutant_rate = -32'sh80000000;
    end else begin
      mutant_rate = FRAC_W'(rate);
    end
  endfunction

  // The rule's inputs of each rate update are kept, so that the next cycle compares its result.
  logic                       update_q = 1'b0;
  logic signed [INTEG_W-1:0]  freq_q;
  band_e                      band_q;

  always_ff @(posedge clk_i) begin
    update_q <= active_i && at_cycle(cycle_i, 41);
    freq_q   <= freq_out;
    band_q   <= band_i;
  end

  // The carrier rate changes only on these updates, so equal results give equal outputs.
  always_comb begin
    if (update_q) begin
      p_rate: assert (carr_out_q == mutant_rate(freq_q, band_q));
    end
  end

endmodule

module lmk_loop_filter_rate_bind;
  bind lmk_loop_filter lmk_loop_filter_rate_equiv u_rate_equiv (
      .carr_out_q(carr_filter_q),
      .*
  );
endmodule
