// Multi-stage synchronizer for asynchronous single-bit inputs.
module lmk_sync #(
  parameter int unsigned STAGES = 2,
  parameter bit RESET_VALUE = 1'b0
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic d_i,
  output logic q_o
);

  `include "lmk_assert.svh"

  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

  initial begin
    assert (STAGES >= 2) else $error("lmk_sync needs two stages or more");
  end

endmodule
