// Host ring checks of the record unit, taken from its ports.
module lmk_rec_check
  import lmk_cfg_pkg::*;
#(
    parameter int unsigned RECORDS = 128  // records the FIFO holds
) (
    input logic        clk_i,
    input logic        rst_ni,
    input rec_cfg_t    cfg_i,
    input logic [31:0] next_seq_i,
    input logic        drop_i,  // the record numbered in this cycle is dropped at intake
    input logic [ 3:0] offer_i,  // valid of the acquisition, symbol, timebase and dump sources
    input logic [ 3:0] taken_i,  // their ready
    input logic [15:0] wr_index_i,
    input logic        stopped_i,
    input logic        awvalid_i,
    input logic        awready_i,
    input logic [31:0] awaddr_i,
    input logic        wvalid_i,
    input logic        wready_i,
    input logic [63:0] wdata_i,
    input logic        wlast_i,
    input logic        bvalid_i,
    input logic        bready_i,
    input logic [ 1:0] bresp_i
);

  `include "lmk_assert.svh"

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // HANDSHAKES
  logic aw_done;
  logic w_done;
  logic b_done;
  logic b_okay;
  logic b_error;

  assign aw_done = awvalid_i && awready_i;
  assign w_done  = wvalid_i && wready_i;
  assign b_done  = bvalid_i && bready_i;
  assign b_okay  = bresp_i == RESP_OKAY;
  assign b_error = b_done && !b_okay;

  // RING MODEL
  // Write and issue indexes, stop and restart as the Writer section states them.
  // A burst is in flight from the cycle its AWVALID rises to the cycle its response is taken.
  // The burst whose AWVALID rises in a cycle was started in the cycle before.
  logic        aw_open_q;
  logic        aw_start;
  logic [ 3:0] flight_q;
  logic [ 3:0] in_flight;
  logic        restart_q;
  logic        restart_active;
  logic        restart_done;
  logic        stopped_q;
  logic [15:0] issue_q;
  logic [15:0] issue_next;
  logic [15:0] write_q;
  logic        may_issue;
  logic        may_issue_q;

  assign aw_start     = awvalid_i && !aw_open_q;
  assign in_flight    = flight_q + 4'(aw_start);
  assign restart_done = restart_q && (in_flight == '0);
  assign issue_next   = (issue_q + 1'b1 == cfg_i.size) ? '0 : issue_q + 1'b1;

  // The Restart section holds off bursts and publication from the pulse on
  assign restart_active = restart_q || cfg_i.restart;

  // No burst is issued from the cycle that takes an error response on
  assign may_issue = cfg_i.enable && !stopped_q && !b_error && !restart_active && (in_flight < 4'd4)
                  && (issue_next != cfg_i.rd_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q   <= 1'b0;
      flight_q    <= '0;
      restart_q   <= 1'b0;
      stopped_q   <= 1'b0;
      issue_q     <= '0;
      write_q     <= '0;
      may_issue_q <= 1'b0;
    end else begin
      aw_open_q   <= awvalid_i && !awready_i;
      flight_q    <= in_flight - 4'(b_done);
      may_issue_q <= may_issue;
      if (restart_done) begin
        restart_q <= 1'b0;
        stopped_q <= 1'b0;
        issue_q   <= '0;
        write_q   <= '0;
      end else begin
        if (cfg_i.restart) begin
          restart_q <= 1'b1;
        end
        if (b_error) begin
          stopped_q <= 1'b1;
        end
        if (aw_start) begin
          issue_q <= issue_next;
        end
        if (b_done && b_okay && !stopped_q && !restart_active) begin
          write_q <= (write_q + 1'b1 == cfg_i.size) ? '0 : write_q + 1'b1;
        end
      end
    end
  end

  // RECORD LEDGER
  // Sequence numbers of the records that the intake has stored and no burst has carried yet, in
  // the order of their numbers. A record is numbered in the cycle before next_seq_i advances, and
  // it is stored unless the intake drops it in that cycle. Every burst must carry the oldest of
  // them in beat 0, so no record reaches the ring twice, out of order or without being stored.
  localparam int unsigned LEDGER_W = $clog2(RECORDS + 1);
  localparam int unsigned SLOT_W = (RECORDS > 1) ? $clog2(RECORDS) : 1;

  logic [ 2:0] beat_q;
  logic        beat0_done;
  logic [31:0] sequence_number;
  logic [31:0] numbered_q;
  logic        dropped_q;
  logic        stored;

  logic [RECORDS-1:0][31:0] ledger_q;
  logic [ SLOT_W-1:0]       ledger_head_q;
  logic [ SLOT_W-1:0]       ledger_tail_q;
  logic [LEDGER_W-1:0]      ledger_count_q;
  logic                     ledger_empty;
  logic                     ledger_full;

  assign beat0_done      = w_done && (beat_q == '0);
  assign sequence_number = wdata_i[63:32];
  assign stored          = (next_seq_i != numbered_q) && !dropped_q;
  assign ledger_empty    = ledger_count_q == '0;
  assign ledger_full     = ledger_count_q == LEDGER_W'(RECORDS);

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(RECORDS - 1)) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q         <= '0;
      numbered_q     <= '0;
      dropped_q      <= 1'b0;
      ledger_head_q  <= '0;
      ledger_tail_q  <= '0;
      ledger_count_q <= '0;
    end else begin
      numbered_q     <= next_seq_i;
      dropped_q      <= drop_i;
      ledger_count_q <= ledger_count_q + LEDGER_W'(stored && !ledger_full)
                      - LEDGER_W'(beat0_done && !ledger_empty);
      if (w_done) begin
        beat_q <= beat_q + 1'b1;
      end
      if (stored && !ledger_full) begin
        ledger_tail_q <= next_slot(ledger_tail_q);
      end
      if (beat0_done && !ledger_empty) begin
        ledger_head_q <= next_slot(ledger_head_q);
      end
    end
  end

  // Entries are data only, qualified by the count.
  always_ff @(posedge clk_i) begin
    if (stored && !ledger_full) begin
      ledger_q[ledger_tail_q] <= numbered_q;
    end
  end

  // SOURCE WAIT
  // The dump bus gets every other record at least. A dump's ready follows its valid by at most
  // DUMP_WAIT_MAX cycles, and any other source's by at most WAIT_MAX, whatever the others offer and
  // however full the FIFO is.
  localparam int unsigned DUMP_WAIT_MAX = 5;
  localparam int unsigned WAIT_MAX = 13;

  logic [3:0][3:0] wait_q;
  logic [3:0]      wait_in_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int source = 0; source < 4; source++) begin
        if (offer_i[source] && !taken_i[source]) begin
          wait_q[source] <= (wait_q[source] == '1) ? wait_q[source] : wait_q[source] + 1'b1;
        end else begin
          wait_q[source] <= '0;
        end
      end
    end
  end

  always_comb begin
    wait_in_bound[0] = wait_q[0] <= 4'(DUMP_WAIT_MAX);
    for (int source = 1; source < 4; source++) begin
      wait_in_bound[source] = wait_q[source] <= 4'(WAIT_MAX);
    end
  end

  // PROPERTIES
  logic ring_from_ledger;
  logic ledger_room;
  logic address_in_order;
  logic issue_allowed;

  assign ring_from_ledger = !beat0_done
                         || (!ledger_empty && (sequence_number == ledger_q[ledger_head_q]));
  assign ledger_room      = !stored || !ledger_full;
  assign address_in_order = !aw_start
                         || (awaddr_i == ({cfg_i.base[31:6], 6'b0} + {10'b0, issue_q, 6'b0}));
  assign issue_allowed    = !aw_start || may_issue_q;

  `LMK_PROVE(p_source_wait, &wait_in_bound, clk_i, rst_ni)
  `LMK_PROVE(p_ring_from_ledger, ring_from_ledger, clk_i, rst_ni)
  `LMK_PROVE(p_ledger_room, ledger_room, clk_i, rst_ni)
  `LMK_PROVE(p_write_index, wr_index_i == write_q, clk_i, rst_ni)
  `LMK_PROVE(p_stopped, stopped_i == stopped_q, clk_i, rst_ni)
  `LMK_PROVE(p_address_in_order, address_in_order, clk_i, rst_ni)
  `LMK_PROVE(p_issue_allowed, issue_allowed, clk_i, rst_ni)

  `LMK_ASSERT(a_source_wait, &wait_in_bound, clk_i, rst_ni)
  `LMK_ASSERT(a_ring_from_ledger, ring_from_ledger, clk_i, rst_ni)
  `LMK_ASSERT(a_ledger_room, ledger_room, clk_i, rst_ni)
  `LMK_ASSERT(a_write_index, wr_index_i == write_q, clk_i, rst_ni)
  `LMK_ASSERT(a_stopped, stopped_i == stopped_q, clk_i, rst_ni)
  `LMK_ASSERT(a_address_in_order, address_in_order, clk_i, rst_ni)
  `LMK_ASSERT(a_issue_allowed, issue_allowed, clk_i, rst_ni)

  // REACH
  `LMK_COVER(c_wrap, restart_done, clk_i, rst_ni)
  `LMK_COVER(c_ledger_full, ledger_full && beat0_done, clk_i, rst_ni)

endmodule
