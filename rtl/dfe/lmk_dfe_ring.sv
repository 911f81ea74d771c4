// Sample ring of one band and its replay onto the ring bus.
module lmk_dfe_ring
  import lmk_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  iq_t                       sample_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_time_t               time_i,    // phase unused
    input  sched_time_t               time_next_i,  // round timing of the next cycle
    /* verilator lint_on UNUSEDSIGNAL */
    output ring_bus_t                 bus_o,
    output ring_bus_t                 bus_registered_o,
    output logic                      done_o,
    output logic        [BLOCK_W-1:0] newest_o
);

  `include "lmk_assert.svh"

  localparam int unsigned POS_W = $clog2(BLOCK_LEN);
  localparam int unsigned RING_SLOT_W = $clog2(RING_DEPTH);
  localparam int unsigned REPLAY_CYCLES = PAIRS_PER_BLOCK;

  // WRITE SIDE
  iq_t                    ring_q        [RING_DEPTH][BLOCK_LEN];
  logic [    BLOCK_W-1:0] write_block_q;
  logic [      POS_W-1:0] write_pos_q;
  logic [RING_SLOT_W-1:0] write_slot;
  logic                   complete;
  logic [    BLOCK_W-1:0] newest_q;
  logic [    BLOCK_W-1:0] newest_d;
  logic                   has_block_q;
  logic                   done_q;

  assign write_slot = write_block_q[RING_SLOT_W-1:0];
  assign complete   = valid_i && (write_pos_q == POS_W'(BLOCK_LEN - 1));
  assign newest_d   = complete ? write_block_q : newest_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      ring_q[write_slot][write_pos_q] <= sample_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_block_q <= '0;
      write_pos_q   <= '0;
      newest_q      <= '1;
      has_block_q   <= 1'b0;
      done_q        <= 1'b0;
    end else begin
      done_q   <= complete;
      newest_q <= newest_d;
      if (complete) begin
        has_block_q <= 1'b1;
      end
      if (valid_i) begin
        write_pos_q <= write_pos_q + 1'b1;
        if (complete) begin
          write_block_q <= write_block_q + 1'b1;
        end
      end
    end
  end

  assign done_o   = done_q;
  assign newest_o = newest_q;

  // ROUND BLOCK
  logic [BLOCK_W-1:0] round_block_q;
  logic               round_has_q;
  logic [BLOCK_W-1:0] current_block;
  logic               current_has;

  assign current_block = time_i.round_start ? newest_q : round_block_q;
  assign current_has   = time_i.round_start ? has_block_q : round_has_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_block_q <= '0;
      round_has_q   <= 1'b0;
    end else if (time_i.round_start) begin
      round_block_q <= newest_q;
      round_has_q   <= has_block_q;
    end
  end

  // READ AHEAD
  // The pair for the next cycle is read now, so the bus needs no ring read after time_i.
  // A round start cannot be foreseen, so pair 0 of the block that will be newest is kept
  // ready as well, and time_i.round_start picks between the two.
  logic [RING_SLOT_W-1:0] next_slot;
  logic [RING_SLOT_W-1:0] start_slot;
  logic [     PAIR_W-1:0] next_pair;
  iq_t  [            1:0] next_pair_q;
  iq_t  [            1:0] start_pair_q;

  assign next_slot  = current_block[RING_SLOT_W-1:0];
  assign start_slot = newest_d[RING_SLOT_W-1:0];
  assign next_pair  = time_i.cycle[PAIR_W-1:0] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_pair_q  <= '0;
      start_pair_q <= '0;
    end else begin
      next_pair_q[0]  <= ring_q[next_slot][{next_pair, 1'b0}];
      next_pair_q[1]  <= ring_q[next_slot][{next_pair, 1'b1}];
      start_pair_q[0] <= ring_q[start_slot][0];
      start_pair_q[1] <= ring_q[start_slot][1];
    end
  end

  // BUS
  logic replay;

  assign replay = (time_i.running || time_i.round_start) && current_has
                  && (time_i.cycle < CYCLE_W'(REPLAY_CYCLES));

  always_comb begin
    bus_o = '0;
    if (replay) begin
      bus_o.valid  = 1'b1;
      bus_o.block  = current_block;
      bus_o.pair   = time_i.cycle[PAIR_W-1:0];
      bus_o.sample = time_i.round_start ? start_pair_q : next_pair_q;
    end
  end

  // REGISTERED BUS
  // The same bus one cycle ahead, from the round timing of the next cycle, so that it leaves a
  // register. A round start takes pair 0 of the block that will be newest, as start_pair_q does.
  ring_bus_t              bus_q;
  ring_bus_t              bus_d;
  logic                   ahead_has;
  logic [    BLOCK_W-1:0] ahead_block;
  iq_t  [            1:0] ahead_sample;

  always_comb begin
    if (time_next_i.round_start) begin
      ahead_block = newest_d;
      ahead_has = has_block_q || complete;
      ahead_sample[0] = ring_q[start_slot][0];
      ahead_sample[1] = ring_q[start_slot][1];
    end else begin
      ahead_block = current_block;
      ahead_has = current_has;
      ahead_sample[0] = ring_q[next_slot][{next_pair, 1'b0}];
      ahead_sample[1] = ring_q[next_slot][{next_pair, 1'b1}];
    end

    bus_d = '0;
    if ((time_next_i.running || time_next_i.round_start) && ahead_has
        && (time_next_i.cycle < CYCLE_W'(REPLAY_CYCLES))) begin
      bus_d.valid  = 1'b1;
      bus_d.block  = ahead_block;
      bus_d.pair   = time_next_i.cycle[PAIR_W-1:0];
      bus_d.sample = ahead_sample;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_q <= '0;
    end else begin
      bus_q <= bus_d;
    end
  end

  assign bus_registered_o = bus_q;

  // ASSERTIONS
  `LMK_ASSERT(BusRegistered, (time_i == $past(time_next_i)) |-> (bus_registered_o == bus_o), clk_i,
              rst_ni)
  `LMK_ASSERT(ReplayNotWritten,
              (replay && valid_i) |-> (write_slot != current_block[RING_SLOT_W-1:0]), clk_i, rst_ni)
  `LMK_ASSERT(ReplayComplete, replay |-> (current_block != write_block_q), clk_i, rst_ni)
  // Between rounds the scheduler rests on the last cycle of phase 3.
  `LMK_ASSERT(TimeSteps, (time_i.running && !time_i.round_start && $past(time_i.running)
                         ) |-> ((time_i.cycle == CYCLE_W'($past(time_i.cycle) + 1'b1))
                                || ((time_i.cycle == $past(time_i.cycle)) && (&time_i.cycle))),
              clk_i, rst_ni)
  `LMK_ASSERT(NewestFollowsWrite, has_block_q |-> (write_block_q == newest_q + 1'b1), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(BusKnown, bus_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(DoneKnown, {done_o, newest_o}, clk_i, rst_ni)
  `LMK_COVER(RingWraps, complete && (write_slot == RING_SLOT_W'(RING_DEPTH - 1)), clk_i, rst_ni)

endmodule
