// Code fraction sums of both lanes of a pair, each the fraction plus a constant of the block.
module lmk_corr_code
  import lmk_pkg::*;
  import lmk_corr_pkg::*;
#(
    parameter bit UPDATE = 1'b1  // form the sums of a rate update as well
) (
    input  logic        [FRAC_W-1:0] frac_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  corr_const_t              const_i,  // update terms unused without UPDATE
    /* verilator lint_on UNUSEDSIGNAL */
    output corr_code_t  [       1:0] code_o
);

  `include "lmk_assert.svh"

  // A carry into the chip is the difference of the high bits of a sum and of the lane's start,
  // which is at most three.
  logic [CODE_SUM_W-1:0] frac;
  logic [CODE_SUM_W-1:0] start;
  logic [CODE_SUM_W-1:0] s_r;
  logic [CODE_SUM_W-1:0] s_2r;
  logic [CODE_SUM_W-1:0] s_s;
  logic [CODE_SUM_W-1:0] s_s_rn;
  logic [CODE_SUM_W-1:0] s_s_2rn;
  logic [CODE_SUM_W-1:0] s_r_s;
  logic [CODE_SUM_W-1:0] s_r_s_rn;

  assign frac = CODE_SUM_W'(frac_i);
  assign start = code_add(frac, const_i.start);
  assign s_r = code_add(frac, const_i.r);
  assign s_2r = code_add(frac, const_i.r2);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] carry(input logic [CODE_SUM_W-1:0] sum,
                                       input logic [CODE_SUM_W-1:0] base);
  /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CODE_SUM_W-FRAC_W-1:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    difference = sum[CODE_SUM_W-1:FRAC_W] - base[CODE_SUM_W-1:FRAC_W];
    return difference[1:0];
  endfunction

  always_comb begin
    code_o = '0;
    code_o[0].miss_sum = {carry(s_r, start) == 2'd1, s_r[FRAC_W-1:0]};
    code_o[1].miss_sum = {carry(s_2r, s_r) == 2'd1, s_2r[FRAC_W-1:0]};
    if (UPDATE) begin
      code_o[0].step_sum = {carry(s_s, start) == 2'd1, s_s[FRAC_W-1:0]};
      code_o[0].hit_sum = {carry(s_s_rn, start), s_s_rn[FRAC_W-1:0]};
      code_o[1].step_sum = {carry(s_r_s, s_r) == 2'd1, s_r_s[FRAC_W-1:0]};
      code_o[1].hit_sum = {carry(s_r_s_rn, s_r), s_r_s_rn[FRAC_W-1:0]};
      code_o[1].miss_sum_hit0 = {carry(s_s_2rn, s_s_rn) == 2'd1, s_s_2rn[FRAC_W-1:0]};
    end
  end

  if (UPDATE) begin : g_update
    assign s_s = code_add(frac, const_i.s);
    assign s_s_rn = code_add(frac, const_i.s_rn);
    assign s_s_2rn = code_add(frac, const_i.s_2rn);
    assign s_r_s = code_add(frac, const_i.r_s);
    assign s_r_s_rn = code_add(frac, const_i.r_s_rn);
  end else begin : g_no_update
    assign s_s = '0;
    assign s_s_rn = '0;
    assign s_s_2rn = '0;
    assign s_r_s = '0;
    assign s_r_s_rn = '0;
  end

endmodule
