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
  item_t                  out_q;

  for (genvar e = 0; e < NUM_ENGINE; e++) begin : g_request
    assign request[e] = item_i[e].valid;
  end

  // ROUND-ROBIN PICK
  // The search starts at the engine after the last winner.
  always_comb begin
    found  = 1'b0;
    winner = pointer_q;
    for (int offset = 0; offset < NUM_ENGINE; offset++) begin
      logic [ENGINE_W:0] index;
      index = (ENGINE_W + 1)'(pointer_q) + (ENGINE_W + 1)'(offset);
      if (index >= (ENGINE_W + 1)'(NUM_ENGINE)) begin
        index = index - (ENGINE_W + 1)'(NUM_ENGINE);
      end
      // Skip an index past the last engine, which a pointer out of range would give
      if (index[ENGINE_W-1:0] < ENGINE_W'(NUM_ENGINE)) begin
        if (!found && request[index[ENGINE_W-1:0]]) begin
          found  = 1'b1;
          winner = index[ENGINE_W-1:0];
        end
      end
    end
  end

  assign take = found && (!out_q.valid || ready_i);

  always_comb begin
    grant = '0;
    grant[winner] = take;
  end

  assign ready_o = grant;

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      pointer_q <= '0;
    end else begin
      if (take) begin
        out_q <= (winner < ENGINE_W'(NUM_ENGINE)) ? item_i[winner] : '0;
        pointer_q <= (winner == ENGINE_W'(NUM_ENGINE - 1)) ? '0 : winner + 1'b1;
      end else if (ready_i) begin
        out_q.valid <= 1'b0;
      end
    end
  end

  assign item_o = out_q;

  `LMK_ASSERT_KNOWN(valid_known, item_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(out_handshake, item_o.valid, ready_i, item_o, clk_i, rst_ni)
  `LMK_ASSERT(one_grant, $onehot0(ready_o), clk_i, rst_ni)
  `LMK_ASSERT(grant_requested, (ready_o & ~request) == '0, clk_i, rst_ni)
  `LMK_ASSERT(pointer_range, pointer_q < ENGINE_W'(NUM_ENGINE), clk_i, rst_ni)
  `LMK_ASSERT(winner_range, take |-> (winner < ENGINE_W'(NUM_ENGINE)), clk_i, rst_ni)
  `LMK_COVER(cover_all_waiting, &request, clk_i, rst_ni)

endmodule
