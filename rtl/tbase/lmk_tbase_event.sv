// Event input synchronizer, edge detector and tag queue.
module lmk_tbase_event
  import lmk_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              event_i,
    input  logic              enable_i,
    input  logic [       1:0] edge_i,          // bit 0 rising, bit 1 falling
    input  logic              strobe_i,
    input  logic [TIME_W-2:0] base_i,          // N - 2, modulo 2^63
    output logic              detect_o,        // an edge was queued
    output logic              missed_o,        // an edge found the queue full
    output logic [      15:0] missed_count_o,
    output logic              tag_valid_o,
    output logic [TIME_W-1:0] tag_o,
    output logic              tag_rising_o,
    input  logic              tag_ready_i
);

  `include "lmk_assert.svh"

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // The tag, the cycle time of the detection cycle minus 2, is 2N - 2 in a strobe cycle and
  // 2N - 3 in any other. An entry keeps N - 2 and the strobe, and the tag is formed where it is
  // read, because the strobe comes from the pin register at the top and leaves no time for a sum.
  typedef struct packed {
    logic              rising;
    logic              strobe;
    logic [TIME_W-2:0] base;
  } entry_t;

  logic             level;
  logic             level_q;
  logic             rising;
  logic             falling;
  logic             detect;
  logic             full;
  logic             empty;
  logic             push;
  logic             pop;
  logic   [PTR_W:0] write_ptr_q;
  logic   [PTR_W:0] read_ptr_q;
  entry_t           queue_q     [DEPTH];
  logic   [   15:0] missed_q;

  // SYNCHRONIZER AND EDGE DETECT
  lmk_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(event_i),
      .q_o(level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= 1'b0;
    end else begin
      level_q <= level;
    end
  end

  assign rising = level && !level_q;
  assign falling = !level && level_q;
  assign detect = enable_i && ((rising && edge_i[0]) || (falling && edge_i[1]));

  // TAG QUEUE
  assign empty = write_ptr_q == read_ptr_q;
  assign full = (write_ptr_q[PTR_W] != read_ptr_q[PTR_W])
             && (write_ptr_q[PTR_W-1:0] == read_ptr_q[PTR_W-1:0]);
  assign push = detect && !full;
  assign pop = tag_ready_i && !empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      missed_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (detect && full && (missed_q != 16'hFFFF)) begin
        missed_q <= missed_q + 1'b1;
      end
    end
  end

  // Queue data needs no reset, because an entry is only read after it was written.
  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[write_ptr_q[PTR_W-1:0]] <= '{rising: rising, strobe: strobe_i, base: base_i};
    end
  end

  entry_t head;

  assign head = queue_q[read_ptr_q[PTR_W-1:0]];
  assign tag_valid_o = !empty;
  assign tag_o = {head.base + (TIME_W - 1)'(head.strobe), !head.strobe};
  assign tag_rising_o = head.rising;
  assign detect_o = push;
  assign missed_o = detect && full;
  assign missed_count_o = missed_q;

  // ASSERTIONS
  `LMK_ASSERT(a_no_overflow, !(push && full), clk_i, rst_ni)
  `LMK_ASSERT(a_no_underflow, !(tag_ready_i && empty), clk_i, rst_ni)
  `LMK_ASSERT(a_one_edge, !(rising && falling), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_valid_known, tag_valid_o, clk_i, rst_ni)
  `LMK_COVER(c_missed, detect && full, clk_i, rst_ni)
  `LMK_COVER(c_full_pop_push, push && pop, clk_i, rst_ni)

endmodule
