// Mode-channel commit port and the commit state of every slot.
module lmk_bsync_commit
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_bsync_pkg::*;
#(
    localparam int unsigned ADDR_W = $clog2(NUM_SLOT)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [ADDR_W-1:0] read_slot_i,
    output commit_state_e read_state_o,
    input logic use_i,  // a used dump of the slot leaves the pipeline
    input logic restart_i,  // that dump restarted the slot
    input logic want_i,  // that dump declared the bit edge with a commit due
    input logic [SLOT_W-1:0] slot_i,
    input logic [GEN_W-1:0] generation_i,
    input ctx_mode_t mode_i,
    output mode_commit_t commit_o,
    input logic commit_ready_i,
    input commit_rsp_t commit_rsp_i
);

  `include "lmk_assert.svh"

  mode_commit_t               commit_q;
  logic                       awaiting_q;
  logic          [ADDR_W-1:0] commit_slot_q;
  commit_state_e              state_q       [NUM_SLOT];
  logic          [ADDR_W-1:0] slot;
  logic                       busy;
  logic                       issue;

  assign slot = slot_i[ADDR_W-1:0];
  assign busy = commit_q.valid || awaiting_q;
  commit_state_e slot_state;
  commit_state_e commit_state;

  always_comb begin
    slot_state = commit_state_e'(0);
    commit_state = commit_state_e'(0);
    read_state_o = commit_state_e'(0);
    if (32'(commit_slot_q) < NUM_SLOT) begin
      commit_state = state_q[commit_slot_q];
    end
    // Check the index before the read so that synthesis sees it bounded
    if (32'(slot) < NUM_SLOT) begin
      slot_state = state_q[slot];
    end
    if (32'(read_slot_i) < NUM_SLOT) begin
      read_state_o = state_q[read_slot_i];
    end
  end

  assign issue = use_i && !busy && (want_i || slot_state == COMMIT_WANTED);

  // PORT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
      awaiting_q <= 1'b0;
      commit_slot_q <= '0;
    end else begin
      if (commit_q.valid && commit_ready_i) begin
        commit_q.valid <= 1'b0;
        awaiting_q <= 1'b1;
      end
      if (commit_rsp_i.valid) begin
        awaiting_q <= 1'b0;
      end
      if (issue) begin
        commit_q.valid <= 1'b1;
        commit_q.slot <= slot_i;
        commit_q.generation <= generation_i;
        commit_q.mode <= mode_i;
        commit_slot_q <= slot;
      end
    end
  end

  assign commit_o = commit_q;

  // SLOT STATES
  // A response only moves a slot that still waits for it, so a restart in between wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        state_q[s] <= COMMIT_NONE;
      end
    end else begin
      if (commit_rsp_i.valid && (commit_state == COMMIT_ISSUED)) begin
        state_q[commit_slot_q] <= commit_rsp_i.refused ? COMMIT_REFUSED : COMMIT_DONE;
      end
      if (restart_i) begin
        state_q[slot] <= COMMIT_NONE;
      end else if (issue) begin
        state_q[slot] <= COMMIT_ISSUED;
      end else if (want_i) begin
        state_q[slot] <= COMMIT_WANTED;
      end
    end
  end

  // ASSERTIONS
  `LMK_ASSERT_HANDSHAKE(a_commit_hold, commit_o.valid, commit_ready_i, commit_o, clk_i, rst_ni)
  `LMK_ASSERT(a_rsp_expected,
              !commit_rsp_i.valid || awaiting_q || (commit_q.valid && commit_ready_i), clk_i,
              rst_ni)
  `LMK_ASSERT(a_one_commit, !(issue && busy), clk_i, rst_ni)
  `LMK_ASSERT(a_slot_range, !use_i || slot_i < SLOT_W'(NUM_SLOT), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_commit_known, commit_o.valid, clk_i, rst_ni)

endmodule
