// Properties of the aiding intake on its own ports, bound into lmk_aid.
module lmk_aid_props
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
#(
    parameter int unsigned DRAIN_WAIT = 73,   // AID_DRAIN_WAIT and a dump's wait for its commit response
    parameter int unsigned HEAD_CYCLES = 8,   // from the FIFO head to the drain port or the drop
    parameter int unsigned PULSE_SLACK = 8    // drop pulses that may still be owed
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        s_axis_aid_tvalid_i,
    input logic        s_axis_aid_tready_o,
    input logic [63:0] s_axis_aid_tdata_i,
    input logic        s_axis_aid_tlast_i,

    input slot_status_t [NUM_SLOT-1:0] slot_status_i,
    input logic                        init_done_i,
    input aid_wr_t                     wr_o,
    input logic                        wr_ready_i,
    input logic [NUM_SLOT-1:0][AID_GEN_W-1:0] gen_o,
    input aid_status_t                 status_o,
    input logic                        drop_o
);

  // PORT LEDGER
  // Every valid message from the port, in order, against the drain writes. A message that leaves
  // without a write must be covered by a drop pulse. The flags are registered, so each property
  // fails one cycle after its cause.
  typedef struct {
    aid_msg_t        msg;
    longint unsigned cycle;
  } entry_t;

  entry_t          pending[$];
  longint unsigned now;
  int unsigned     beats;
  logic [63:0]     head_beat;
  longint unsigned frames;          // framing errors seen on the port
  longint unsigned drops;           // drop pulses
  longint unsigned skipped;         // messages that left the ledger without a write
  logic            init_seen;       // init_done_i high in an earlier cycle since reset
  logic            unknown_q;       // a write matched no pending message
  logic            out_of_order_q;  // more messages passed over than drops cover
  logic            waited_out_q;    // the oldest pending message is older than the bound
  int unsigned     past_cycles;     // cycles since reset, up to 3
  slot_status_t    [NUM_SLOT-1:0] status_q;
  slot_status_t    [NUM_SLOT-1:0] status_qq;
  logic [NUM_SLOT-1:0][AID_GEN_W-1:0] gen_q;

  wire take = s_axis_aid_tvalid_i && s_axis_aid_tready_o;
  wire write = wr_o.valid && wr_ready_i;

  function automatic logic active(slot_state_e state);
    return state == SLOT_ARMED || state == SLOT_RUNNING;
  endfunction

  initial now = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      beats <= 0;
      frames <= 0;
      drops <= 0;
      skipped <= 0;
      init_seen <= 1'b0;
      unknown_q <= 1'b0;
      out_of_order_q <= 1'b0;
      waited_out_q <= 1'b0;
      past_cycles <= 0;
    end else begin
      entry_t entry;
      longint unsigned frames_now;
      longint unsigned drops_now;
      longint unsigned skipped_now;
      int index;
      // Static variables of the block, so set on every edge
      frames_now = frames;
      drops_now = drops + (drop_o ? 1 : 0);
      skipped_now = skipped;
      index = -1;
      now <= now + 1;
      if (past_cycles < 3) past_cycles <= past_cycles + 1;
      if (init_done_i) init_seen <= 1'b1;
      if (write) begin
        foreach (pending[m]) if (index < 0 && pending[m].msg == wr_o.msg) index = m;
        if (index >= 0) begin
          skipped_now += longint'(index);
          for (int k = 0; k <= index; k++) void'(pending.pop_front());
        end
      end
      unknown_q <= write && index < 0;
      if (take) begin
        if (beats == 0) head_beat = s_axis_aid_tdata_i;
        if (s_axis_aid_tlast_i) begin
          if (beats != 1) frames_now++;
          else begin
            entry.msg.slot = head_beat[SLOT_W-1:0];
            entry.msg.generation = head_beat[15:8];
            entry.msg.tag = head_beat[63:16];
            entry.msg.freq = s_axis_aid_tdata_i[31:0];
            entry.msg.rate = s_axis_aid_tdata_i[63:32];
            entry.cycle = now;
            pending.push_back(entry);
          end
          beats <= 0;
        end else beats <= beats + 1;
      end
      // Each drop pulse beyond the framing errors stands for the oldest pending message
      while (pending.size() > 0 && drops_now > frames_now + skipped_now) begin
        void'(pending.pop_front());
        skipped_now++;
      end
      frames <= frames_now;
      drops <= drops_now;
      skipped <= skipped_now;
      // Drop pulses are given one per cycle after their drops, so a burst may leave several to come
      out_of_order_q <= drops_now + PULSE_SLACK < frames_now + skipped_now;
      waited_out_q <= pending.size() > 0 &&
                      now - pending[0].cycle > longint'(AID_DEPTH + 1) * (DRAIN_WAIT + HEAD_CYCLES);
    end
  end

  always @(posedge clk_i) begin
    status_q <= slot_status_i;
    status_qq <= status_q;
    gen_q <= gen_o;
  end

  // READY
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_axis_aid_tready_o)
  else $error("aiding TREADY high in reset");

  a_ready_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axis_aid_tready_o |-> init_seen)
  else $error("aiding TREADY high before the loops' clear");

  a_ready_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axis_aid_tready_o |-> status_o.level < AID_DEPTH)
  else $error("aiding TREADY high with %0d messages in the FIFO", status_o.level);

  // Ready is low only for a full FIFO once the loops' clear has ended
  a_ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_seen && status_o.level < AID_DEPTH |-> s_axis_aid_tready_o)
  else $error("aiding TREADY low with %0d messages in the FIFO after the loops' clear", status_o.level);

  // NO MESSAGE LOST, DUPLICATED OR REORDERED
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !unknown_q)
  else $error("aiding drain wrote a message that is not pending from the port (duplicate, reordered or made up)");

  a_write_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_of_order_q)
  else $error("aiding drain passed over %0d messages with %0d drop pulses beside %0d framing errors",
              skipped, drops, frames);

  a_write_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> wr_o.msg.slot < NUM_SLOT)
  else $error("aiding drain writes slot %0d", wr_o.msg.slot);

  a_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !waited_out_q)
  else $error("an aiding message taken from the port has not left the FIFO within its bound");

  // DRAIN PORT
  a_drain_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_o.valid && !wr_ready_i |=> wr_o.valid && $stable(wr_o.msg))
  else $error("aiding drain offer dropped or changed before it was taken");

  a_drain_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_o.valid |-> ##[0:DRAIN_WAIT] wr_ready_i)
  else $error("aiding drain offer waited more than %0d cycles", DRAIN_WAIT);

  // AIDING GENERATION
  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_gen
    logic advance;
    assign advance = status_q[s].generation != status_qq[s].generation ||
                     (active(status_qq[s].state) && !active(status_q[s].state));
    a_gen_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_cycles >= 3 |->
                     gen_o[s] == AID_GEN_W'(gen_q[s] + AID_GEN_W'(advance)))
    else $error("aiding generation of slot %0d is %0d after %0d", s, gen_o[s], gen_q[s]);
  end

endmodule

// Every top-level test runs the properties on the intake
bind lmk_aid lmk_aid_props u_aid_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .s_axis_aid_tvalid_i(s_axis_aid_tvalid_i),
    .s_axis_aid_tready_o(s_axis_aid_tready_o),
    .s_axis_aid_tdata_i (s_axis_aid_tdata_i),
    .s_axis_aid_tlast_i (s_axis_aid_tlast_i),
    .slot_status_i      (slot_status_i),
    .init_done_i        (init_done_i),
    .wr_o               (wr_o),
    .wr_ready_i         (wr_ready_i),
    .gen_o              (gen_o),
    .status_o           (status_o),
    .drop_o             (drop_o)
);
