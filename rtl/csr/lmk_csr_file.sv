// Table-driven file of read-write registers with byte strobes.
module lmk_csr_file
  import lmk_reg_pkg::*;
#(
    parameter type entry_t = logic,  // packed struct of addr, mask (bits that are stored) and reset
    parameter int unsigned COUNT = 1,  // registers outside the banks
    parameter entry_t [COUNT-1:0] ENTRIES = '0,
    parameter int unsigned BANKS = 1,
    parameter int unsigned BANK_COUNT = 1,  // registers of each bank
    parameter entry_t [BANK_COUNT-1:0] BANK_ENTRIES = '0,  // addresses are offsets in the bank
    parameter reg_addr_t BANK_BASE = '0,
    parameter reg_addr_t BANK_STRIDE = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Access executed in this cycle
    input  logic                                   write_i,
    input  reg_addr_t                              addr_i,
    input  reg_data_t                              wdata_i,
    input  logic      [                       3:0] wstrb_i,
    input  logic                                   refuse_i,  // the write breaks a limit
    output reg_data_t                              lanes_o,   // disabled lanes as zero
    output logic      [COUNT+BANKS*BANK_COUNT-1:0] hit_o,
    output reg_data_t [COUNT+BANKS*BANK_COUNT-1:0] merged_o,  // contents the write would leave
    output reg_data_t                              rdata_o,   // zero when no register is hit

    // Single registers first, then BANK_COUNT per bank
    output reg_data_t [COUNT+BANKS*BANK_COUNT-1:0] q_o
);

  `include "lmk_assert.svh"

  localparam int unsigned FileCount = COUNT + BANKS * BANK_COUNT;

  // TABLE
  function automatic entry_t file_entry(input int unsigned index);
    entry_t      entry;
    int unsigned offset;
    offset = index - COUNT;
    if (index < COUNT) begin
      entry = ENTRIES[index];
    end else begin
      entry = BANK_ENTRIES[offset%BANK_COUNT];
      entry.addr = BANK_BASE + reg_addr_t'(offset / BANK_COUNT) * BANK_STRIDE + entry.addr;
    end
    return entry;
  endfunction

  // BYTE LANES
  reg_data_t lane_mask;

  always_comb begin
    for (int lane = 0; lane < REG_DATA_W / 8; lane++) begin
      lane_mask[8*lane+:8] = {8{wstrb_i[lane]}};
    end
  end

  assign lanes_o = wdata_i & lane_mask;

  // REGISTERS
  reg_data_t [FileCount-1:0] file_q;

  for (genvar index = 0; index < FileCount; index++) begin : g_reg
    localparam entry_t Entry = file_entry(index);

    assign hit_o[index]    = addr_i == Entry.addr;
    assign merged_o[index] = ((file_q[index] & ~lane_mask) | lanes_o) & Entry.mask;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        file_q[index] <= Entry.reset;
      end else if (write_i && hit_o[index] && !refuse_i) begin
        file_q[index] <= merged_o[index];
      end
    end

    `LMK_ASSERT(a_reserved_zero, (file_q[index] & ~Entry.mask) == '0, clk_i, rst_ni)
  end

  assign q_o = file_q;

  // READ DATA
  always_comb begin
    rdata_o = '0;
    for (int index = 0; index < FileCount; index++) begin
      rdata_o |= hit_o[index] ? file_q[index] : '0;
    end
  end

  // ASSERTIONS
  `LMK_ASSERT(a_one_hit, $onehot0(hit_o), clk_i, rst_ni)

endmodule
