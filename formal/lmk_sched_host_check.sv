// Answer bounds of the scheduler's request sequencer, taken from its ports.
module lmk_sched_host_check #(
    parameter int unsigned ACCESS_MAX = 98  // cycles from an access of the shared agent to its end
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] valid_i,  // clone, mode commit, rate commit and host requests
    input logic [3:0] ready_i,
    input logic [3:0] answer_i,  // their responses
    input logic       host_commit_i  // the host request is a commit
);

  `include "lmk_assert.svh"

  // A request taken by the sequencer is answered once, on its own port. A hardware or host commit
  // takes at most two accesses and is answered within COMMIT_MAX cycles of being taken, and any
  // request, with at most eight accesses, within ANSWER_MAX.
  localparam int unsigned ACCESSES_MAX = 8;
  localparam int unsigned ANSWER_MAX = 4 + ACCESSES_MAX * ACCESS_MAX;
  localparam int unsigned COMMIT_MAX = 4 + 2 * ACCESS_MAX;
  localparam int unsigned AGE_W = 10;

  logic [      3:0] taken;
  logic [      3:0] open_q;
  logic [AGE_W-1:0] age_q;
  logic             host_commit_q;

  assign taken = valid_i & ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= '0;
      age_q         <= '0;
      host_commit_q <= 1'b0;
    end else begin
      open_q <= (open_q & ~answer_i) | taken;
      if (taken[0]) begin
        host_commit_q <= host_commit_i;
      end
      if (taken != '0) begin
        age_q <= '0;
      end else if ((open_q != '0) && (age_q != '1)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  logic one_open;
  logic answer_owned;
  logic commit_in_bound;
  logic answer_in_bound;

  assign one_open        = (open_q & (open_q - 1'b1)) == '0;
  assign answer_owned    = (answer_i & ~open_q) == '0;
  assign commit_in_bound = !(open_q[1] || open_q[2] || (open_q[0] && host_commit_q))
                        || (age_q < AGE_W'(COMMIT_MAX));
  assign answer_in_bound = (open_q == '0) || (age_q < AGE_W'(ANSWER_MAX));

  `LMK_PROVE(p_one_open, one_open, clk_i, rst_ni)
  `LMK_PROVE(p_answer_owned, answer_owned, clk_i, rst_ni)
  `LMK_PROVE(p_commit_bound, commit_in_bound, clk_i, rst_ni)
  `LMK_PROVE(p_answer_bound, answer_in_bound, clk_i, rst_ni)

  `LMK_ASSERT(a_one_open, one_open, clk_i, rst_ni)
  `LMK_ASSERT(a_answer_owned, answer_owned, clk_i, rst_ni)
  `LMK_ASSERT(a_commit_bound, commit_in_bound, clk_i, rst_ni)
  `LMK_ASSERT(a_answer_bound, answer_in_bound, clk_i, rst_ni)

endmodule
