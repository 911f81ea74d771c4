// Round-robin merge of one held item per engine onto a bus of one item per cycle.
module lmk_hold_arb
  import lmk_pkg::*;
#(
    parameter type item_t = dump_t  // a packed struct with a valid field
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  item_t [NUM_ENGINE-1:0] item_i,
    output logic  [NUM_ENGINE-1:0] ready_o,
    output item_t                  item_o,
    input  logic                   ready_i
);

  `include "lmk_assert.svh"

  logic  [NUM_ENGINE-1:0] request;
  logic  [NUM_ENGINE-1:0] grant;
  logic  [  ENGINE_W-1:0] pointer_q;
  logic  [  ENGINE_W-1:0] winner;
  logic                   found;
  logic                   take;
  logic                   pop;
  logic  [           1:0] entries_next;
  logic                   room_next;  // the output queue takes an item in the next cycle
  logic  [NUM_ENGINE-1:0] grant_q;  // engine whose ready is high, one-hot
  logic  [  ENGINE_W-1:0] taken;
  item_t                  taken_item;
  logic  [  ENGINE_W-1:0] pointer_d;
  logic  [  ENGINE_W-1:0] start;  // first engine of the search
  logic  [NUM_ENGINE-1:0] waiting;
  item_t                  out_q;
  item_t                  spare_q;  // second entry behind out_q

  for (genvar e = 0; e < NUM_ENGINE; e++) begin : g_request
    assign request[e] = item_i[e].valid;
  end

  // ROUND-ROBIN PICK
  // The search starts at the engine after the last winner, and its winner is granted in the next
  // cycle, so the readies leave flops. An engine holds its item until ready, so the granted engine
  // still offers it. A grant is given only for a cycle in which the two-entry output queue has
  // room whatever the sink does, which keeps one item per cycle.
  always_comb begin
    found  = 1'b0;
    winner = start;
    for (int offset = 0; offset < NUM_ENGINE; offset++) begin
      logic [ENGINE_W:0] index;
      index = (ENGINE_W + 1)'(start) + (ENGINE_W + 1)'(offset);
      if (index >= (ENGINE_W + 1)'(NUM_ENGINE)) begin
        index = index - (ENGINE_W + 1)'(NUM_ENGINE);
      end
      // Skip an index past the last engine, which a pointer out of range would give
      if (index[ENGINE_W-1:0] < ENGINE_W'(NUM_ENGINE)) begin
        if (!found && waiting[index[ENGINE_W-1:0]]) begin
          found  = 1'b1;
          winner = index[ENGINE_W-1:0];
        end
      end
    end
  end

  assign take = |(grant_q & request);
  assign pointer_d = take ? ((taken == ENGINE_W'(NUM_ENGINE - 1)) ? '0 : taken + 1'b1) : pointer_q;
  assign start = pointer_d;
  assign waiting = request & ~grant_q;  // an engine taken now may offer nothing in the next cycle
  assign pop = out_q.valid && ready_i;
  assign entries_next = 2'(out_q.valid) + 2'(spare_q.valid) + 2'(take) - 2'(pop);
  assign room_next = entries_next <= 2'd1;

  always_comb begin
    grant = '0;
    grant[winner] = found && room_next;
    taken = '0;
    taken_item = '0;
    for (int e = 0; e < NUM_ENGINE; e++) begin
      if (grant_q[e]) begin
        taken = ENGINE_W'(e);
        taken_item = item_i[e];
      end
    end
  end

  assign ready_o = grant_q;

  // OUTPUT QUEUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      spare_q <= '0;
      pointer_q <= '0;
      grant_q <= '0;
    end else begin
      grant_q <= grant;
      pointer_q <= pointer_d;

      if (!out_q.valid || pop) begin
        if (spare_q.valid) begin
          out_q <= spare_q;
          spare_q <= take ? taken_item : '0;
        end else begin
          out_q <= take ? taken_item : '0;
        end
      end else if (take) begin
        spare_q <= taken_item;
      end
    end
  end

  assign item_o = out_q;

  `LMK_ASSERT_KNOWN(valid_known, item_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(out_handshake, item_o.valid, ready_i, item_o, clk_i, rst_ni)
  `LMK_ASSERT(one_grant, $onehot0(ready_o), clk_i, rst_ni)
  `LMK_ASSERT(grant_requested, (ready_o & ~request) == '0, clk_i, rst_ni)
  `LMK_ASSERT(pointer_range, pointer_q < ENGINE_W'(NUM_ENGINE), clk_i, rst_ni)
  `LMK_ASSERT(winner_range, found |-> (winner < ENGINE_W'(NUM_ENGINE)), clk_i, rst_ni)
  `LMK_ASSERT(grant_room, (|grant_q) |-> !spare_q.valid, clk_i, rst_ni)
  `LMK_ASSERT(spare_behind, spare_q.valid |-> out_q.valid, clk_i, rst_ni)
  `LMK_COVER(cover_all_waiting, &request, clk_i, rst_ni)

endmodule
