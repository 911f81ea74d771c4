// Inertial-aiding intake: stream slave, message FIFO, slot checks, aiding generations and counters.
module lmk_aid
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stream slave
    input  logic        s_axis_aid_tvalid_i,
    output logic        s_axis_aid_tready_o,
    input  logic [63:0] s_axis_aid_tdata_i,
    input  logic        s_axis_aid_tlast_i,

    // Scheduler slot state
    input slot_status_t [NUM_SLOT-1:0] slot_status_i,
    input logic         [NUM_SLOT-1:0] slot_rate_hw_i,

    // Loops
    input  logic                                  init_done_i,
    output aid_wr_t                               wr_o,
    input  logic                                  wr_ready_i,
    output logic    [NUM_SLOT-1:0][AID_GEN_W-1:0] gen_o,

    // Registers and errors
    input  aid_clear_t  clear_i,
    output aid_status_t status_o,
    output logic        drop_o
);

  `include "lmk_assert.svh"

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned PENDING_W = 7;
  localparam int unsigned SLOT_SPAN = 1 << SLOT_W;

  typedef enum logic [1:0] {
    BEAT_FIRST  = 2'd0,
    BEAT_SECOND = 2'd1,
    BEAT_EXTRA  = 2'd2   // past the second beat without TLAST
  } beat_e;

  typedef enum logic [1:0] {
    REASON_RANGE = 2'd0,
    REASON_IDLE  = 2'd1,
    REASON_SOFT  = 2'd2,
    REASON_GEN   = 2'd3
  } reason_e;

  function automatic logic [COUNT_W-1:0] bump(input logic [COUNT_W-1:0] count, input logic step,
                                              input logic clear);
    logic [COUNT_W-1:0] base;
    base = clear ? '0 : count;
    return (step && (base != '1)) ? base + 1'b1 : base;
  endfunction

  // FRAMING
  logic                     take;
  logic                     tready_q;
  beat_e                    beat_q;
  logic     [AID_TAG_W-1:0] first_tag_q;
  logic     [AID_GEN_W-1:0] first_gen_q;
  logic     [   SLOT_W-1:0] first_slot_q;
  logic                     push;
  logic                     frame_drop;
  aid_msg_t                 push_msg;

  assign take = s_axis_aid_tvalid_i && tready_q;
  assign push = take && s_axis_aid_tlast_i && (beat_q == BEAT_SECOND);
  assign frame_drop = take && s_axis_aid_tlast_i && (beat_q != BEAT_SECOND);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= BEAT_FIRST;
    end else if (take) begin
      if (s_axis_aid_tlast_i) begin
        beat_q <= BEAT_FIRST;
      end else if (beat_q == BEAT_FIRST) begin
        beat_q <= BEAT_SECOND;
      end else begin
        beat_q <= BEAT_EXTRA;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && (beat_q == BEAT_FIRST)) begin
      first_slot_q <= s_axis_aid_tdata_i[5:0];
      first_gen_q  <= s_axis_aid_tdata_i[15:8];
      first_tag_q  <= s_axis_aid_tdata_i[63:16];
    end
  end

  always_comb begin
    push_msg.slot       = first_slot_q;
    push_msg.generation = first_gen_q;
    push_msg.tag        = first_tag_q;
    push_msg.freq       = s_axis_aid_tdata_i[31:0];
    push_msg.rate       = s_axis_aid_tdata_i[63:32];
  end

  // Bits 7:6 of the first beat are ignored
  logic unused_beat;
  assign unused_beat = ^s_axis_aid_tdata_i[7:6];

  // FIFO
  logic                       head_valid;
  aid_msg_t                   head;
  logic                       check;
  logic     [AID_LEVEL_W-1:0] held;  // messages in the FIFO unit, for the level check

  lmk_aid_fifo u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .data_i      (push_msg),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (check),
      .count_o     (held)
  );

  // AIDING GENERATIONS
  logic [NUM_SLOT-1:0][AID_GEN_W-1:0] gen_q;
  logic [NUM_SLOT-1:0][    GEN_W-1:0] last_generation_q;
  logic [NUM_SLOT-1:0]                last_engaged_q;
  logic [NUM_SLOT-1:0]                engaged;
  logic [NUM_SLOT-1:0]                advance;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      engaged[slot] = (slot_status_i[slot].state == SLOT_ARMED)
          || (slot_status_i[slot].state == SLOT_RUNNING);
      advance[slot] = (slot_status_i[slot].generation != last_generation_q[slot])
          || (last_engaged_q[slot] && !engaged[slot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      last_generation_q <= '0;
      last_engaged_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        last_generation_q[slot] <= slot_status_i[slot].generation;
        last_engaged_q[slot] <= engaged[slot];
        if (advance[slot]) begin
          gen_q[slot] <= gen_q[slot] + 1'b1;
        end
      end
    end
  end

  assign gen_o = gen_q;

  // HEAD CHECKS
  // The head is checked when the message before it has left, against the slot state of this
  // cycle, and its verdict is held in a register for one cycle (drop) or until the loops take it.
  logic     verdict_pass_q;  // offered to the loops
  logic     verdict_drop_q;  // leaves in this cycle
  logic     verdict_valid;
  reason_e  verdict_reason_q;
  aid_msg_t verdict_msg_q;
  logic     in_range;
  logic     drop;
  reason_e  reason;
  logic     leave;
  logic     head_drop;
  logic     taken;

  assign verdict_valid = verdict_pass_q || verdict_drop_q;
  assign check = head_valid && !verdict_valid;
  assign in_range = head.slot < SLOT_W'(NUM_SLOT);

  // Slot state over every value of the slot field, so that no read passes the end of a vector
  logic [SLOT_SPAN-1:0]                engaged_span;
  logic [SLOT_SPAN-1:0]                rate_hw_span;
  logic [SLOT_SPAN-1:0][AID_GEN_W-1:0] gen_span;

  assign engaged_span = SLOT_SPAN'(engaged);
  assign rate_hw_span = SLOT_SPAN'(slot_rate_hw_i);
  assign gen_span = (SLOT_SPAN * AID_GEN_W)'(gen_q);

  always_comb begin
    drop   = 1'b1;
    reason = REASON_GEN;
    if (!in_range) begin
      reason = REASON_RANGE;
    end else if (!engaged_span[head.slot]) begin
      reason = REASON_IDLE;
    end else if (!rate_hw_span[head.slot]) begin
      reason = REASON_SOFT;
    end else if (head.generation != gen_span[head.slot]) begin
      reason = REASON_GEN;
    end else begin
      drop = 1'b0;
    end
  end

  assign head_drop = verdict_drop_q;
  assign taken = verdict_pass_q && wr_ready_i;
  assign leave = head_drop || taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_pass_q   <= 1'b0;
      verdict_drop_q   <= 1'b0;
      verdict_reason_q <= REASON_RANGE;
    end else if (check) begin
      verdict_pass_q   <= !drop;
      verdict_drop_q   <= drop;
      verdict_reason_q <= reason;
    end else begin
      if (taken) begin
        verdict_pass_q <= 1'b0;
      end
      verdict_drop_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check) begin
      verdict_msg_q <= head;
    end
  end

  assign wr_o.valid = verdict_pass_q;
  assign wr_o.msg   = verdict_msg_q;

  // LEVEL AND READY
  // The level counts a message from the edge that takes its second beat to the edge on which it
  // leaves, the head and the verdict included, so the RAM never holds more than the level.
  logic [AID_LEVEL_W-1:0] level_q;
  logic [AID_LEVEL_W-1:0] level_d;
  logic                   init_seen_q;

  assign level_d = level_q + AID_LEVEL_W'(push) - AID_LEVEL_W'(leave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      init_seen_q <= 1'b0;
      tready_q <= 1'b0;
    end else begin
      level_q <= level_d;
      init_seen_q <= init_seen_q || init_done_i;
      tready_q <= (init_seen_q || init_done_i) && (level_d < AID_LEVEL_W'(AID_DEPTH));
    end
  end

  assign s_axis_aid_tready_o = tready_q;

  // COUNTERS
  logic [       31:0] taken_q;
  logic [COUNT_W-1:0] range_q;
  logic [COUNT_W-1:0] idle_q;
  logic [COUNT_W-1:0] soft_q;
  logic [COUNT_W-1:0] generation_q;
  logic [COUNT_W-1:0] frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      range_q <= '0;
      idle_q <= '0;
      soft_q <= '0;
      generation_q <= '0;
      frame_q <= '0;
    end else begin
      if (taken) begin
        taken_q <= (clear_i.taken ? '0 : taken_q) + 1'b1;
      end else if (clear_i.taken) begin
        taken_q <= '0;
      end
      range_q <= bump(range_q, head_drop && (verdict_reason_q == REASON_RANGE), clear_i.drop_a);
      idle_q <= bump(idle_q, head_drop && (verdict_reason_q == REASON_IDLE), clear_i.drop_a);
      soft_q <= bump(soft_q, head_drop && (verdict_reason_q == REASON_SOFT), clear_i.drop_b);
      generation_q <= bump(
          generation_q, head_drop && (verdict_reason_q == REASON_GEN), clear_i.drop_b
      );
      frame_q <= bump(frame_q, frame_drop, clear_i.drop_c);
    end
  end

  assign status_o.level = level_q;
  assign status_o.ready = tready_q;
  assign status_o.taken = taken_q;
  assign status_o.drop_range = range_q;
  assign status_o.drop_idle = idle_q;
  assign status_o.drop_soft = soft_q;
  assign status_o.drop_gen = generation_q;
  assign status_o.drop_frame = frame_q;

  // ERROR PULSES
  // A framing drop and a head drop can meet in one cycle, and the error input takes one pulse a
  // cycle, so the second waits in a count. A head drop needs two cycles, and the count grows only
  // while both kinds drop, which the 64 messages in the FIFO bound.
  logic [PENDING_W-1:0] pending_q;
  logic [PENDING_W-1:0] pending_sum;
  logic                 drop_q;

  assign pending_sum = pending_q + PENDING_W'(frame_drop) + PENDING_W'(head_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      drop_q <= 1'b0;
    end else begin
      drop_q <= pending_sum != '0;
      pending_q <= (pending_sum != '0) ? pending_sum - 1'b1 : '0;
    end
  end

  assign drop_o = drop_q;

  // ASSERTIONS
  `LMK_ASSERT(a_level_range, level_q <= AID_LEVEL_W'(AID_DEPTH), clk_i, rst_ni)
  `LMK_ASSERT(a_no_push_when_full, push |-> (level_q < AID_LEVEL_W'(AID_DEPTH)), clk_i, rst_ni)
  `LMK_ASSERT(a_leave_counted, leave |-> (level_q != '0), clk_i, rst_ni)
  `LMK_ASSERT(a_ready_not_full, tready_q |-> (level_q < AID_LEVEL_W'(AID_DEPTH)), clk_i, rst_ni)
  `LMK_ASSERT(a_ready_after_init, tready_q |-> init_seen_q, clk_i, rst_ni)
  `LMK_ASSERT(a_level_parts, level_q == held + AID_LEVEL_W'(verdict_valid), clk_i, rst_ni)
  `LMK_ASSERT(a_pending_bound, pending_q < PENDING_W'(AID_DEPTH + 4), clk_i, rst_ni)
  `LMK_ASSERT(a_drop_after_check, head_drop |-> $past(check), clk_i, rst_ni)
  `LMK_ASSERT(a_one_verdict, !(verdict_pass_q && verdict_drop_q), clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_wr_hold, wr_o.valid, wr_ready_i, wr_o.msg, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_wr_valid_known, wr_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_tready_known, s_axis_aid_tready_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_beat_known,
                    s_axis_aid_tvalid_i ? {s_axis_aid_tlast_i, s_axis_aid_tdata_i} : '0, clk_i,
                    rst_ni)
  `LMK_ASSERT(a_stream_hold,
              (s_axis_aid_tvalid_i && !s_axis_aid_tready_o) |=> (s_axis_aid_tvalid_i && $stable
              ({s_axis_aid_tlast_i, s_axis_aid_tdata_i})), clk_i, rst_ni)
  `LMK_COVER(c_full, level_q == AID_LEVEL_W'(AID_DEPTH), clk_i, rst_ni)
  `LMK_COVER(c_both_drops, frame_drop && head_drop, clk_i, rst_ni)
  `LMK_COVER(c_wait_for_loops, wr_o.valid && !wr_ready_i, clk_i, rst_ni)

endmodule
