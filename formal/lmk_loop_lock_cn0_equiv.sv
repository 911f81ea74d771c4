// The lock block's C/N0 rule against a copy that takes a zero scaled product as negative.
module lmk_loop_lock_cn0_equiv
  import lmk_loop_pkg::*;
(
    input logic                           clk_i,
    input logic                           active_i,
    input logic         [JOB_CYCLE_W-1:0] cycle_i,
    input logic signed  [     PROD_W-1:0] product_i,
    input logic                           cn0_zero_q,
    input logic         [      CN0_W-1:0] cn0_q
);

  // MUTATED RULE
  function automatic logic [CN0_W-1:0] mutant_cn0(input logic zero,
                                                  input logic signed [PROD_W-1:0] product);
    logic signed [PROD_W-1:0] scaled;
    scaled = product >>> 10;
    if (zero || (scaled <= 0)) begin
      mutant_cn0 = '0;
    end else if (scaled > PROD_W'(65535)) begin
      mutant_cn0 = '1;
    end else begin
      mutant_cn0 = CN0_W'(scaled);
    end
  endfunction

  // The rule's inputs of each C/N0 update are kept, so that the next cycle compares its result.
  logic                     update_q = 1'b0;
  logic                     zero_q;
  logic signed [PROD_W-1:0] product_q;

  always_ff @(posedge clk_i) begin
    update_q  <= active_i && at_cycle(cycle_i, 48);
    zero_q    <= cn0_zero_q;
    product_q <= product_i;
  end

  // C/N0 changes only on these updates, so equal results give equal outputs.
  always_comb begin
    if (update_q) begin
      p_cn0: assert (cn0_q == mutant_cn0(zero_q, product_q));
    end
  end

endmodule

module lmk_loop_lock_cn0_bind;
  bind lmk_loop_lock lmk_loop_lock_cn0_equiv u_cn0_equiv (.*);
endmodule
