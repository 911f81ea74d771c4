// Event input synchronizer, edge detector and tag queue.
module lmk_tbase_event
  import lmk_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              event_i,
    input  logic              enable_i,
    input  logic [       1:0] edge_i,          // bit 0 rising, bit 1 falling
    input  logic [TIME_W-1:0] time_i,          // cycle time of this cycle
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
  localparam logic [TIME_W-1:0] DETECT_LATENCY = TIME_W'(2);

  typedef struct packed {
    logic              rising;
    logic [TIME_W-1:0] tag;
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
      queue_q[write_ptr_q[PTR_W-1:0]] <= '{rising: rising, tag: time_i - DETECT_LATENCY};
    end
  end

  assign tag_valid_o = !empty;
  assign tag_o = queue_q[read_ptr_q[PTR_W-1:0]].tag;
  assign tag_rising_o = queue_q[read_ptr_q[PTR_W-1:0]].rising;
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
