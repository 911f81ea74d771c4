// Service bound of the shared agent at one context bank, taken from the bank's ports.
module lmk_sched_agent_check #(
    parameter int unsigned ACCESS_MAX = 48  // cycles from a request to the bank to its end
) (
    input logic clk_i,
    input logic rst_ni,
    input logic request_i,  // the shared agent asks this bank
    input logic done_i      // the access ends
);

  `include "lmk_assert.svh"

  localparam int unsigned WAIT_W = 7;

  logic [WAIT_W-1:0] wait_q;
  logic              in_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (request_i && !done_i) begin
      wait_q <= (wait_q == '1) ? wait_q : wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  assign in_bound = wait_q <= WAIT_W'(ACCESS_MAX);

  `LMK_PROVE(p_access_bound, in_bound, clk_i, rst_ni)
  `LMK_ASSERT(a_access_bound, in_bound, clk_i, rst_ni)

endmodule
