// Message ledger, ready rule and drain bound of the aiding intake, taken from its ports.
module lmk_aid_check
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
#(
    parameter int unsigned DRAIN_WAIT = 4,  // longest run of drain ready low that the loops allow
    parameter int unsigned HEAD_WAIT = 8    // longest run without an exit while the FIFO holds one
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                tvalid_i,
    input logic                                tready_i,
    input logic [63:0]                         tdata_i,
    input logic                                tlast_i,
    input slot_status_t [NUM_SLOT-1:0]         slot_status_i,
    input logic         [NUM_SLOT-1:0]         slot_rate_hw_i,
    input logic                                init_done_i,
    input aid_wr_t                             wr_i,
    input logic                                wr_ready_i,
    input logic         [NUM_SLOT-1:0][AID_GEN_W-1:0] gen_i,
    input logic         [AID_LEVEL_W-1:0]      level_i,
    input logic                                choose_i      // track the message taken in this cycle
);

  `include "lmk_assert.svh"

  localparam int unsigned WAIT_W = $clog2(DRAIN_WAIT + HEAD_WAIT + 2) + 1;

  // PORT BEATS
  // beat_q counts the beats of the message in progress, saturating at two.
  logic        take;
  logic [ 1:0] beat_q;
  logic [63:0] first_q;
  logic        push;
  aid_msg_t    message;

  assign take = tvalid_i && tready_i;
  assign push = take && tlast_i && (beat_q == 2'd1);

  always_comb begin
    message            = '0;
    message.slot       = first_q[5:0];
    message.generation = first_q[15:8];
    message.tag        = first_q[63:16];
    message.freq       = tdata_i[31:0];
    message.rate       = tdata_i[63:32];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= '0;
      first_q <= '0;
    end else if (take) begin
      beat_q <= tlast_i ? 2'd0 : ((beat_q == 2'd2) ? 2'd2 : beat_q + 1'b1);
      if (beat_q == 2'd0) begin
        first_q <= tdata_i;
      end
    end
  end

  // READY RULE
  logic init_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
    end else if (init_done_i) begin
      init_seen_q <= 1'b1;
    end
  end

  // CHECK RULES
  // A message passes when none of RANGE, IDLE, SOFT and GEN applies in the cycle of the check.
  function automatic logic dropped_by_rules(aid_msg_t m, slot_status_t [NUM_SLOT-1:0] status,
                                            logic [NUM_SLOT-1:0] rate_hw,
                                            logic [NUM_SLOT-1:0][AID_GEN_W-1:0] gen);
    if (m.slot >= SLOT_W'(NUM_SLOT)) begin
      return 1'b1;
    end
    if ((status[m.slot].state != SLOT_ARMED) && (status[m.slot].state != SLOT_RUNNING)) begin
      return 1'b1;
    end
    if (!rate_hw[m.slot]) begin
      return 1'b1;
    end
    return m.generation != gen[m.slot];
  endfunction

  // EVENTS OF THE CYCLE BEFORE
  // A drop is seen only through the level, so every edge is judged one cycle later, when the
  // level after it is known.
  logic                   push_q;
  logic                   pick_q;
  aid_msg_t               message_q;
  logic                   drain_q;
  aid_msg_t               drained_q;
  logic [AID_LEVEL_W-1:0] level_q;
  logic                   offer_q;
  logic                   accepted_q;

  logic                   drain;
  logic                   tracking_q;
  logic                   pick;

  assign drain = wr_i.valid && wr_ready_i;
  assign pick  = push && choose_i && !tracking_q && !pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q     <= 1'b0;
      pick_q     <= 1'b0;
      message_q  <= '0;
      drain_q    <= 1'b0;
      drained_q  <= '0;
      level_q    <= '0;
      offer_q    <= 1'b0;
      accepted_q <= 1'b0;
    end else begin
      push_q     <= push;
      pick_q     <= pick;
      message_q  <= message;
      drain_q    <= drain;
      drained_q  <= wr_i.msg;
      level_q    <= level_i;
      offer_q    <= wr_i.valid;
      accepted_q <= drain;
    end
  end

  // Messages that left the FIFO on the edge before this cycle, and those of them dropped
  logic [AID_LEVEL_W:0] exits;
  logic                 exit_one;
  logic                 dropped;

  assign exits    = {1'b0, level_q} + (AID_LEVEL_W + 1)'(push_q) - {1'b0, level_i};
  assign exit_one = exits == (AID_LEVEL_W + 1)'(1);
  assign dropped  = exit_one && !drain_q;

  // CHOSEN MESSAGE
  // The chosen message is followed from the edge that takes it, with the number of messages ahead
  // of it in the FIFO. It must be the next to leave once none is ahead, and it must leave as it
  // came, either on the drain port or dropped by a rule that applies to it.
  aid_msg_t               chosen_q;
  logic [AID_LEVEL_W-1:0] ahead_q;
  aid_msg_t               followed;
  logic                   rule_q;
  logic                   rule_qq;
  logic                   head_leaves;
  logic                   drained_right;
  logic                   dropped_right;

  assign followed    = tracking_q ? chosen_q : message_q;
  assign head_leaves = tracking_q && exit_one && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      chosen_q   <= '0;
      ahead_q    <= '0;
      rule_q     <= 1'b0;
      rule_qq    <= 1'b0;
    end else begin
      rule_q  <= dropped_by_rules(followed, slot_status_i, slot_rate_hw_i, gen_i);
      rule_qq <= rule_q;
      if (pick_q) begin
        tracking_q <= 1'b1;
        chosen_q   <= message_q;
        ahead_q    <= level_q - AID_LEVEL_W'(exit_one);
      end else if (tracking_q && exit_one) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // A drop leaves in the cycle after its check, so the rule is taken from that cycle, or from the
  // cycle of the exit itself.
  assign drained_right = drained_q == chosen_q;
  assign dropped_right = rule_q || rule_qq;

  // OFFERS
  // A message that is offered passed its check, which is taken in the cycle of the offer or the
  // cycle before.
  slot_status_t [NUM_SLOT-1:0]                status_q;
  logic         [NUM_SLOT-1:0]                rate_hw_q;
  logic         [NUM_SLOT-1:0][AID_GEN_W-1:0] gen_q;
  logic                                       offer_new;
  logic                                       offer_passes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q  <= '0;
      rate_hw_q <= '0;
      gen_q     <= '0;
    end else begin
      status_q  <= slot_status_i;
      rate_hw_q <= slot_rate_hw_i;
      gen_q     <= gen_i;
    end
  end

  assign offer_new    = wr_i.valid && (!offer_q || accepted_q);
  assign offer_passes = !dropped_by_rules(wr_i.msg, slot_status_i, slot_rate_hw_i, gen_i)
                     || !dropped_by_rules(wr_i.msg, status_q, rate_hw_q, gen_q);

  // DRAIN WAIT
  // Cycles in a row in which the FIFO held a message and none left
  logic [WAIT_W-1:0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else begin
      if ((level_q != '0) && (exits == '0)) begin
        stall_q <= (stall_q == '1) ? stall_q : stall_q + 1'b1;
      end else begin
        stall_q <= '0;
      end
    end
  end

  // PROPERTIES
  `LMK_PROVE(p_ready_rule, tready_i == (init_seen_q && (level_i < AID_LEVEL_W'(AID_DEPTH))), clk_i, rst_ni)
  `LMK_PROVE(p_level_max, level_i <= AID_LEVEL_W'(AID_DEPTH), clk_i, rst_ni)
  `LMK_PROVE(p_exit_held, exits <= {1'b0, level_q}, clk_i, rst_ni)
  `LMK_PROVE(p_one_exit, exits <= (AID_LEVEL_W + 1)'(1), clk_i, rst_ni)
  `LMK_PROVE(p_drain_counted, !drain_q || exit_one, clk_i, rst_ni)
  `LMK_PROVE(p_offer_held, !wr_i.valid || (level_i != '0), clk_i, rst_ni)
  `LMK_PROVE(p_offer_stable, !(offer_q && !accepted_q) || (wr_i.valid && (wr_i.msg == drained_q)), clk_i, rst_ni)
  `LMK_PROVE(p_offer_passes, !offer_new || offer_passes, clk_i, rst_ni)
  `LMK_PROVE(p_chosen_inside, !tracking_q || (ahead_q < level_i) || exit_one, clk_i, rst_ni)
  // One property per bit, so each proof keeps a single bit of every FIFO entry
  for (genvar b = 0; b < $bits(aid_msg_t); b++) begin : g_chosen_bit
    `LMK_PROVE(p_chosen_drained, !(head_leaves && drain_q) || (drained_q[b] == chosen_q[b]), clk_i, rst_ni)
  end
  `LMK_PROVE(p_chosen_dropped, !(head_leaves && dropped) || dropped_right, clk_i, rst_ni)
  `LMK_PROVE(p_head_wait, stall_q <= WAIT_W'(HEAD_WAIT + DRAIN_WAIT), clk_i, rst_ni)

  `LMK_ASSERT(a_ready_rule, tready_i == (init_seen_q && (level_i < AID_LEVEL_W'(AID_DEPTH))), clk_i, rst_ni)
  `LMK_ASSERT(a_level_max, level_i <= AID_LEVEL_W'(AID_DEPTH), clk_i, rst_ni)
  `LMK_ASSERT(a_exit_held, exits <= {1'b0, level_q}, clk_i, rst_ni)
  `LMK_ASSERT(a_one_exit, exits <= (AID_LEVEL_W + 1)'(1), clk_i, rst_ni)
  `LMK_ASSERT(a_drain_counted, !drain_q || exit_one, clk_i, rst_ni)
  `LMK_ASSERT(a_offer_held, !wr_i.valid || (level_i != '0), clk_i, rst_ni)
  `LMK_ASSERT(a_offer_stable, !(offer_q && !accepted_q) || (wr_i.valid && (wr_i.msg == drained_q)), clk_i, rst_ni)
  `LMK_ASSERT(a_offer_passes, !offer_new || offer_passes, clk_i, rst_ni)
  `LMK_ASSERT(a_chosen_inside, !tracking_q || (ahead_q < level_i) || exit_one, clk_i, rst_ni)
  `LMK_ASSERT(a_chosen_drained, !(head_leaves && drain_q) || drained_right, clk_i, rst_ni)
  `LMK_ASSERT(a_chosen_dropped, !(head_leaves && dropped) || dropped_right, clk_i, rst_ni)
  `LMK_ASSERT(a_head_wait, stall_q <= WAIT_W'(HEAD_WAIT + DRAIN_WAIT), clk_i, rst_ni)

  // REACH
  `LMK_COVER(c_full, level_i == AID_LEVEL_W'(AID_DEPTH), clk_i, rst_ni)
  `LMK_COVER(c_chosen_drained, head_leaves && drain_q, clk_i, rst_ni)
  `LMK_COVER(c_chosen_dropped, head_leaves && dropped, clk_i, rst_ni)

endmodule
