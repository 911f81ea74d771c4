// Table-driven file of read-write registers with byte strobes.
module lmk_csr_file
  import lmk_reg_pkg::*;
#(
    parameter int unsigned COUNT = 1,
    parameter reg_addr_t [COUNT-1:0] ADDRS = '0,
    parameter reg_data_t [COUNT-1:0] MASKS = '0,  // bits that are stored
    parameter reg_data_t [COUNT-1:0] RESETS = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Access executed in this cycle
    input  logic                  write_i,
    input  reg_addr_t             addr_i,
    input  reg_data_t             wdata_i,
    input  logic      [      3:0] wstrb_i,
    input  logic                  refuse_i,  // the write breaks a limit and changes nothing
    output reg_data_t             lanes_o,   // write data with every disabled lane as zero
    output logic      [COUNT-1:0] hit_o,
    output reg_data_t [COUNT-1:0] merged_o,  // contents the write would leave, for limit checks
    output reg_data_t             rdata_o,   // zero when no register is hit

    output reg_data_t [COUNT-1:0] q_o
);

  `include "lmk_assert.svh"

  // BYTE LANES
  reg_data_t lane_mask;

  always_comb begin
    for (int lane = 0; lane < REG_DATA_W / 8; lane++) begin
      lane_mask[8*lane+:8] = {8{wstrb_i[lane]}};
    end
  end

  assign lanes_o = wdata_i & lane_mask;

  // REGISTERS
  reg_data_t [COUNT-1:0] file_q;

  for (genvar index = 0; index < COUNT; index++) begin : g_reg
    assign hit_o[index]    = addr_i == ADDRS[index];
    assign merged_o[index] = ((file_q[index] & ~lane_mask) | lanes_o) & MASKS[index];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        file_q[index] <= RESETS[index];
      end else if (write_i && hit_o[index] && !refuse_i) begin
        file_q[index] <= merged_o[index];
      end
    end
  end

  assign q_o = file_q;

  // READ DATA
  always_comb begin
    rdata_o = '0;
    for (int index = 0; index < COUNT; index++) begin
      rdata_o |= hit_o[index] ? file_q[index] : '0;
    end
  end

  // ASSERTIONS
  `LMK_ASSERT(a_one_hit, $onehot0(hit_o), clk_i, rst_ni)
  `LMK_ASSERT(a_reserved_zero, (file_q & ~MASKS) == '0, clk_i, rst_ni)

endmodule
