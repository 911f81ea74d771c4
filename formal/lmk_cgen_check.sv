// Arbitration bound and response latency of the code generator, taken from its ports.
module lmk_cgen_check
  import lmk_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [CGEN_REQ-1:0] req_valid_i,
    input logic [CGEN_REQ-1:0] gnt_i,
    input logic [CGEN_REQ-1:0] rsp_valid_i
);

  `include "lmk_assert.svh"

  // A held request is granted at most GRANT_MAX cycles after its valid rises, and every grant is
  // answered on its own port RESPONSE_LATENCY cycles later.
  localparam int unsigned GRANT_MAX = 13;
  localparam int unsigned RESPONSE_LATENCY = 5;
  localparam int unsigned WAIT_W = 4;

  // WAIT COUNTERS
  logic [CGEN_REQ-1:0][WAIT_W-1:0] wait_q;
  logic [CGEN_REQ-1:0]             in_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int port = 0; port < CGEN_REQ; port++) begin
        if (req_valid_i[port] && !gnt_i[port]) begin
          wait_q[port] <= (wait_q[port] == '1) ? wait_q[port] : wait_q[port] + 1'b1;
        end else begin
          wait_q[port] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < CGEN_REQ; port++) begin
      in_bound[port] = wait_q[port] <= WAIT_W'(GRANT_MAX);
    end
  end

  // GRANT HISTORY
  logic [RESPONSE_LATENCY-1:0][CGEN_REQ-1:0] granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      granted_q <= {granted_q[RESPONSE_LATENCY-2:0], gnt_i};
    end
  end

  // PROPERTIES
  `LMK_PROVE(p_grant_bound, &in_bound, clk_i, rst_ni)
  `LMK_PROVE(p_response_latency, rsp_valid_i == granted_q[RESPONSE_LATENCY-1], clk_i, rst_ni)

  `LMK_ASSERT(a_grant_bound, &in_bound, clk_i, rst_ni)
  `LMK_ASSERT(a_response_latency, rsp_valid_i == granted_q[RESPONSE_LATENCY-1], clk_i, rst_ni)

  // REACH
  `LMK_COVER(c_longest_wait, wait_q[CGEN_REQ-1] == WAIT_W'(GRANT_MAX), clk_i, rst_ni)

endmodule
