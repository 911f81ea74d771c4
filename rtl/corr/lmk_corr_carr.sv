// Carrier sums of both lanes of a pair, formed side by side from the pair's start state.
module lmk_corr_carr
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_corr_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input  corr_nco_t    nco_i,     // phases and rates only
    input  corr_shadow_t shadow_i,  // rate channel only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         hit0_i,    // lane 0 applies the rate update
    output corr_carr_t   carr0_o,
    output corr_carr_t   carr1_o
);

  `include "lmk_assert.svh"

  localparam int unsigned CARR_STEP_SHIFT = 16;
  localparam int unsigned REL_W = FRAC_W + 3;

  // CARRIER PHASE
  // The sums cover the fraction and the change of the cycle count over the pair, which is at most
  // three either way. The cycle count itself is brought up to date a cycle later.
  logic [REL_W-1:0] phase;
  logic [REL_W-1:0] carr_rate;
  logic [REL_W-1:0] carr_rate_new;
  logic [REL_W-1:0] carr_step;

  assign phase = REL_W'(nco_i.carr_phase[FRAC_W-1:0]);
  assign carr_rate = REL_W'($signed(nco_i.carr_rate));
  assign carr_rate_new = REL_W'($signed(shadow_i.rate_a.carr_rate));
  assign carr_step = REL_W'($signed(shadow_i.rate_b.carr_step)) << CARR_STEP_SHIFT;

  // Sums of the fraction and the change of the cycle count, sign-extended to a phase
  function automatic logic [PHASE64_W-1:0] sum2(input logic [REL_W-1:0] a,
                                                input logic [REL_W-1:0] b);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_W:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = add_select(SUM_W'(a), SUM_W'(b), 1'b0);
    return PHASE64_W'($signed(total[REL_W-1:0]));
  endfunction

  function automatic logic [PHASE64_W-1:0] sum3(input logic [REL_W-1:0] a,
                                                input logic [REL_W-1:0] b,
                                                input logic [REL_W-1:0] c);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = add3_select(SUM_W'(a), SUM_W'(b), SUM_W'(c));
    return PHASE64_W'($signed(total[REL_W-1:0]));
  endfunction

  function automatic logic [PHASE64_W-1:0] sum4(input logic [REL_W-1:0] a,
                                                input logic [REL_W-1:0] b,
                                                input logic [REL_W-1:0] c,
                                                input logic [REL_W-1:0] d);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = add4_select(SUM_W'(a), SUM_W'(b), SUM_W'(c), SUM_W'(d));
    return PHASE64_W'($signed(total[REL_W-1:0]));
  endfunction

  // LANE 0
  always_comb begin
    carr0_o.carr_hit_mid = sum2(phase, carr_step);
    carr0_o.carr_hit_adv = sum3(phase, carr_step, carr_rate_new);
    carr0_o.carr_miss_adv = sum2(phase, carr_rate);
  end

  // LANE 1
  // Lane 1 starts from lane 0's result, so each of its sums is taken from the pair's start as one
  // multi-operand add. At most one lane of a pair applies an update.
  always_comb begin
    carr1_o.carr_hit_mid = sum3(phase, carr_rate, carr_step);
    carr1_o.carr_hit_adv = sum4(phase, carr_rate, carr_step, carr_rate_new);
    if (hit0_i) begin
      carr1_o.carr_miss_adv = sum4(phase, carr_step, carr_rate_new, carr_rate_new);
    end else begin
      carr1_o.carr_miss_adv = sum3(phase, carr_rate, carr_rate);
    end
  end

endmodule
