// Dump queue of the loops, written on every bus transfer and never full within the budget.
module lmk_loop_queue
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dump_t       dump_i,       // the queue keeps only the fields the loops use
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        dump_take_i,
    input  logic        pop_i,        // read the head, data in the next cycle
    output logic        empty_o,
    output loop_entry_t entry_o,
    output logic        overflow_o
);

  `include "lmk_assert.svh"

  localparam int unsigned ENTRY_W = $bits(loop_entry_t);
  localparam int unsigned COUNT_W = QUEUE_ADDR_W + 1;

  logic        [QUEUE_ADDR_W-1:0] write_q;
  logic        [QUEUE_ADDR_W-1:0] read_q;
  logic        [     COUNT_W-1:0] count_q;
  logic                           overflow_q;
  logic                           transfer;
  logic                           full;
  logic                           push;
  loop_entry_t                    entry;
  logic        [     ENTRY_W-1:0] rdata;

  assign transfer = dump_take_i && dump_i.valid;
  assign full = count_q == COUNT_W'(QUEUE_DEPTH);
  assign push = transfer && !full;
  assign empty_o = count_q == '0;

  // ENTRY
  always_comb begin
    entry = '0;
    if (dump_i.kind == DUMP_KIND_STATUS) begin
      entry.kind = ENTRY_STATUS;
    end else if (dump_i.flags.invalid) begin
      entry.kind = ENTRY_INVALID;
    end else if (dump_i.flags.short_int) begin
      entry.kind = ENTRY_SHORT;
    end else begin
      entry.kind = ENTRY_DUMP;
    end
    entry.slot = dump_i.slot;
    entry.generation = dump_i.generation;
    entry.band = dump_i.band;
    entry.epoch = dump_i.epoch;
    entry.int_len = dump_i.int_len;
    entry.profile = dump_i.profile;
    entry.partial_valid = dump_i.flags.partial_valid;
    entry.carr_rate = dump_i.carr_rate;
    entry.code_rate = dump_i.code_rate;
    entry.rate_hw = dump_i.setting.rate_hw;
    entry.fdma = dump_i.setting.fdma;
    entry.next_len = dump_i.setting.int_len;
    entry.sample_time = dump_i.sample_time[AID_TAG_W-1:0];
    entry.total = narrow(dump_i.total);
    entry.partial = narrow(dump_i.partial);
  end

  lmk_ram_tp #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(write_q),
      .wdata_i(entry),
      .re_i   (pop_i),
      .raddr_i(read_q),
      .rdata_o(rdata)
  );

  assign entry_o = loop_entry_t'(rdata);

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q    <= '0;
      read_q     <= '0;
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop_i) begin
        read_q <= read_q + 1'b1;
      end
      count_q    <= count_q + COUNT_W'(push) - COUNT_W'(pop_i);
      overflow_q <= transfer && full;
    end
  end

  assign overflow_o = overflow_q;

  // ASSERTIONS
  `LMK_ASSERT(QueuePopNotEmpty, pop_i |-> !empty_o, clk_i, rst_ni)
  `LMK_ASSERT(QueueCountRange, count_q <= COUNT_W'(QUEUE_DEPTH), clk_i, rst_ni)
  // The budget of 48 slots at 1 ms keeps the queue below 96 entries.
  `LMK_ASSERT(QueueWithinBudget, !(transfer && full), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(QueueTransferKnown, transfer, clk_i, rst_ni)

endmodule
