// Replay checks of one sample ring against the band samples written into it.
module lmk_dfe_ring_check
  import lmk_pkg::*;
#(
    localparam int unsigned POS_W = $clog2(BLOCK_LEN),
    localparam int unsigned INDEX_W = BLOCK_W + POS_W
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       valid_i,
    input iq_t                        sample_i,
    input sched_time_t                time_i,
    input ring_bus_t                  bus_i,
    input logic                       done_i,
    input logic        [BLOCK_W-1:0]  newest_i,
    input logic        [INDEX_W-1:0]  watch_i      // band sample followed through the ring
);

  `include "lmk_assert.svh"

  // WRITE MODEL
  // Band sample n completes block n div 64 when n mod 64 is 63.
  logic [INDEX_W-1:0] count_q;
  logic               complete;
  logic               done_q;
  logic [BLOCK_W-1:0] newest_q;
  logic               has_block_q;

  assign complete = valid_i && (count_q[POS_W-1:0] == POS_W'(BLOCK_LEN - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      done_q      <= 1'b0;
      newest_q    <= '1;
      has_block_q <= 1'b0;
    end else begin
      count_q <= count_q + INDEX_W'(valid_i);
      done_q  <= complete;
      if (complete) begin
        newest_q    <= count_q[INDEX_W-1:POS_W];
        has_block_q <= 1'b1;
      end
    end
  end

  // WATCHED SAMPLE
  logic seen_q;
  iq_t  watched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q    <= 1'b0;
      watched_q <= '0;
    end else if (valid_i && (count_q == watch_i)) begin
      seen_q    <= 1'b1;
      watched_q <= sample_i;
    end
  end

  // ROUND BLOCK MODEL
  logic [BLOCK_W-1:0] round_block_q;
  logic               round_has_q;
  logic [BLOCK_W-1:0] round_block;
  logic               round_has;

  assign round_block = time_i.round_start ? newest_q : round_block_q;
  assign round_has   = time_i.round_start ? has_block_q : round_has_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_block_q <= '0;
      round_has_q   <= 1'b0;
    end else if (time_i.round_start) begin
      round_block_q <= newest_q;
      round_has_q   <= has_block_q;
    end
  end

  // PROPERTIES
  logic                   replay;
  ring_bus_t              expected;
  logic [INDEX_W-1:0]     lane_index [2];
  logic [1:0]             lane_ok;
  logic                   bus_shape;

  assign replay = (time_i.running || time_i.round_start) && round_has
               && (time_i.cycle < CYCLE_W'(PAIRS_PER_BLOCK));

  always_comb begin
    expected = '0;
    if (replay) begin
      expected.valid = 1'b1;
      expected.block = round_block;
      expected.pair  = time_i.cycle[PAIR_W-1:0];
    end
  end

  // Every lane of a replayed pair carries the band sample it names, as it was written.
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      lane_index[lane] = {bus_i.block, bus_i.pair, 1'(lane)};
      lane_ok[lane] = !bus_i.valid || (lane_index[lane] != watch_i)
                   || (seen_q && (bus_i.sample[lane] == watched_q));
    end
  end

  assign bus_shape = ({bus_i.valid, bus_i.block, bus_i.pair} == {expected.valid, expected.block,
                                                                 expected.pair})
                  && (bus_i.valid || (bus_i.sample == '0));

  `LMK_PROVE(p_bus_shape, bus_shape, clk_i, rst_ni)
  `LMK_PROVE(p_lane_sample, lane_ok == 2'b11, clk_i, rst_ni)
  `LMK_PROVE(p_done, done_i == done_q, clk_i, rst_ni)
  `LMK_PROVE(p_newest, newest_i == newest_q, clk_i, rst_ni)

  `LMK_ASSERT(a_bus_shape, bus_shape, clk_i, rst_ni)
  `LMK_ASSERT(a_lane_sample, lane_ok == 2'b11, clk_i, rst_ni)
  `LMK_ASSERT(a_done, done_i == done_q, clk_i, rst_ni)
  `LMK_ASSERT(a_newest, newest_i == newest_q, clk_i, rst_ni)

endmodule
