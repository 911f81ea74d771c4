// Host ring checks of the record unit, taken from its ports.
module lmk_rec_check
  import lmk_cfg_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input rec_cfg_t    cfg_i,
    input logic [31:0] next_seq_i,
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

  assign aw_done = awvalid_i && awready_i;
  assign w_done  = wvalid_i && wready_i;
  assign b_done  = bvalid_i && bready_i;
  assign b_okay  = bresp_i == RESP_OKAY;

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

  assign may_issue = cfg_i.enable && !stopped_q && !restart_active && (in_flight < 4'd4)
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
        if (b_done && !b_okay) begin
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

  // SEQUENCE MODEL
  // Beat 0 of each burst carries the sequence number in bits 63 to 32.
  logic [ 2:0] beat_q;
  logic        sent_any_q;
  logic [31:0] last_sequence_q;
  logic        beat0_done;
  logic [31:0] sequence_number;
  logic [31:0] sequence_step;
  logic [31:0] sequence_age;

  assign beat0_done      = w_done && (beat_q == '0);
  assign sequence_number = wdata_i[63:32];
  assign sequence_step   = sequence_number - last_sequence_q;
  assign sequence_age    = next_seq_i - sequence_number;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q          <= '0;
      sent_any_q      <= 1'b0;
      last_sequence_q <= '0;
    end else begin
      if (w_done) begin
        beat_q <= beat_q + 1'b1;
      end
      if (beat0_done) begin
        sent_any_q      <= 1'b1;
        last_sequence_q <= sequence_number;
      end
    end
  end

  // PROPERTIES
  logic sequence_fresh;
  logic sequence_created;
  logic address_in_order;
  logic issue_allowed;

  assign sequence_fresh      = !(beat0_done && sent_any_q)
                            || ((sequence_step != '0) && !sequence_step[31]);
  assign sequence_created    = !beat0_done || ((sequence_age != '0) && !sequence_age[31]);
  assign address_in_order    = !aw_start
                            || (awaddr_i == ({cfg_i.base[31:6], 6'b0} + {10'b0, issue_q, 6'b0}));
  assign issue_allowed       = !aw_start || may_issue_q;

  `LMK_PROVE(p_sequence_fresh, sequence_fresh, clk_i, rst_ni)
  `LMK_PROVE(p_sequence_created, sequence_created, clk_i, rst_ni)
  `LMK_PROVE(p_write_index, wr_index_i == write_q, clk_i, rst_ni)
  `LMK_PROVE(p_stopped, stopped_i == stopped_q, clk_i, rst_ni)
  `LMK_PROVE(p_address_in_order, address_in_order, clk_i, rst_ni)
  `LMK_PROVE(p_issue_allowed, issue_allowed, clk_i, rst_ni)

  `LMK_ASSERT(a_sequence_fresh, sequence_fresh, clk_i, rst_ni)
  `LMK_ASSERT(a_sequence_created, sequence_created, clk_i, rst_ni)
  `LMK_ASSERT(a_write_index, wr_index_i == write_q, clk_i, rst_ni)
  `LMK_ASSERT(a_stopped, stopped_i == stopped_q, clk_i, rst_ni)
  `LMK_ASSERT(a_address_in_order, address_in_order, clk_i, rst_ni)
  `LMK_ASSERT(a_issue_allowed, issue_allowed, clk_i, rst_ni)

  // REACH
  `LMK_COVER(c_wrap, restart_done, clk_i, rst_ni)

endmodule
