// Aiding records of the slots, written by the drain port and copied by clone events.
module lmk_loop_record
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // State RAM port of the core, which the record RAM follows
    input logic              core_req_i,
    input logic              core_we_i,
    input logic [SLOT_W-1:0] core_addr_i,
    input logic              clearing_i,   // the clear after reset
    input logic              copy_i,       // a clone event writes its target
    input logic              port_free_i,  // the core leaves the state port free in this cycle

    // Drain port
    input  aid_wr_t                               aid_wr_i,
    output logic                                  aid_wr_ready_o,
    input  logic    [NUM_SLOT-1:0][AID_GEN_W-1:0] aid_gen_i,

    // The record of the last core read, from the second cycle after it
    output aid_record_t read_record_o,
    output logic        read_enable_o,
    output logic        read_valid_o,

    // Window
    input  logic [SLOT_W-1:0] window_slot_i,
    output logic              window_enable_o,
    output logic              window_valid_o,
    input  logic              enable_write_i,
    input  logic [SLOT_W-1:0] enable_slot_i,
    input  logic              enable_value_i
);

  `include "lmk_assert.svh"

  localparam int unsigned RECORD_DEPTH = 64;
  localparam int unsigned RECORD_ADDR_W = 6;
  localparam int unsigned RECORD_W = $bits(aid_record_t);

  // DRAIN PORT
  logic take;

  assign aid_wr_ready_o = port_free_i;
  assign take = aid_wr_i.valid && port_free_i;

  // RECORD RAM
  logic                     ram_req;
  logic                     ram_we;
  logic        [SLOT_W-1:0] ram_addr;
  aid_record_t              ram_wdata;
  aid_record_t              ram_rdata;
  aid_record_t              record_q;
  logic                     read_q;
  logic        [SLOT_W-1:0] read_slot_q;
  logic                     enable_snap_q;
  logic                     valid_snap_q;
  logic                     copy_write;

  // A copy writes the target's record only from a valid source.
  assign copy_write = copy_i && valid_snap_q;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = aid_wr_i.msg.slot;
    ram_wdata = '0;
    if (core_req_i) begin
      ram_addr = core_addr_i;
      if (!core_we_i) begin
        ram_req = 1'b1;
      end else if (clearing_i) begin
        ram_req = 1'b1;
        ram_we  = 1'b1;
      end else if (copy_write) begin
        ram_req   = 1'b1;
        ram_we    = 1'b1;
        ram_wdata = record_q;
      end
    end else if (take) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_wdata.freq = aid_wr_i.msg.freq;
      ram_wdata.rate = aid_wr_i.msg.rate;
      ram_wdata.tag = aid_wr_i.msg.tag;
    end
  end

  logic [RECORD_W-1:0] rdata;

  lmk_ram_sp #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH(RECORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (RECORD_ADDR_W'(ram_addr)),
      .wdata_i(ram_wdata),
      .wmask_i({RECORD_W{1'b1}}),
      .rdata_o(rdata)
  );

  assign ram_rdata = aid_record_t'(rdata);

  // GENERATION, WRITTEN AND ENABLE FLAGS
  logic [NUM_SLOT-1:0]                written_q;
  logic [NUM_SLOT-1:0][AID_GEN_W-1:0] tag_gen_q;
  logic [NUM_SLOT-1:0]                enable_q;
  logic [NUM_SLOT-1:0]                valid_q;  // each record's validity in the cycle before

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      tag_gen_q <= '0;
      enable_q  <= '0;
      valid_q   <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        valid_q[slot] <= written_q[slot] && (tag_gen_q[slot] == aid_gen_i[slot]);
        if (copy_i && (core_addr_i == SLOT_W'(slot))) begin
          written_q[slot] <= valid_snap_q;
          tag_gen_q[slot] <= aid_gen_i[slot];
          enable_q[slot]  <= enable_snap_q;
        end else begin
          if (take && (aid_wr_i.msg.slot == SLOT_W'(slot))) begin
            written_q[slot] <= 1'b1;
            tag_gen_q[slot] <= aid_wr_i.msg.generation;
          end
          if (enable_write_i && (enable_slot_i == SLOT_W'(slot))) begin
            enable_q[slot] <= enable_value_i;
          end
        end
      end
    end
  end

  // READ SNAPSHOT
  // The flags are taken in the cycle after the read, which no write of the drain port, the window
  // or a clone can reach before, so they stand as in the cycle of the read.
  logic read_enable;
  logic read_valid;

  always_comb begin
    read_enable = 1'b0;
    read_valid  = 1'b0;
    if (read_slot_q < SLOT_W'(NUM_SLOT)) begin
      read_enable = enable_q[read_slot_q];
      read_valid  = valid_q[read_slot_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      read_slot_q   <= '0;
      enable_snap_q <= 1'b0;
      valid_snap_q  <= 1'b0;
    end else begin
      read_q <= core_req_i && !core_we_i;
      if (core_req_i && !core_we_i) begin
        read_slot_q <= core_addr_i;
      end
      if (read_q) begin
        enable_snap_q <= read_enable;
        valid_snap_q  <= read_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      record_q <= ram_rdata;
    end
  end

  assign read_record_o = record_q;
  assign read_enable_o = enable_snap_q;
  assign read_valid_o  = valid_snap_q;

  // WINDOW
  always_comb begin
    window_enable_o = 1'b0;
    window_valid_o  = 1'b0;
    if (window_slot_i < SLOT_W'(NUM_SLOT)) begin
      window_enable_o = enable_q[window_slot_i];
      window_valid_o  = written_q[window_slot_i]
                      && (tag_gen_q[window_slot_i] == aid_gen_i[window_slot_i]);
    end
  end

  // ASSERTIONS
  `LMK_ASSERT_HANDSHAKE(DrainHandshake, aid_wr_i.valid, aid_wr_ready_o, aid_wr_i.msg, clk_i, rst_ni)
  `LMK_ASSERT(DrainSlotInRange, aid_wr_i.valid |-> aid_wr_i.msg.slot < SLOT_W'(NUM_SLOT), clk_i,
              rst_ni)
  `LMK_ASSERT(DrainAndCoreApart, take |-> !core_req_i, clk_i, rst_ni)
  `LMK_ASSERT(CopyNotWithWindow, copy_i |-> !enable_write_i, clk_i, rst_ni)
  `LMK_ASSERT(CopyIsWrite, copy_i |-> core_req_i && core_we_i, clk_i, rst_ni)

endmodule
