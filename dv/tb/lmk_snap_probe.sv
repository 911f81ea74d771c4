// Read port monitor of the snapshot memory, bound into the snapshot unit.
module lmk_snap_probe
  import lmk_cfg_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   rd_req_i,
  input logic [SNAP_ADDR_W-1:0] rd_addr_i,
  input logic [63:0]            rd_data_o
);

  logic                   pending_q;
  logic                   pending2_q;
  logic [SNAP_ADDR_W-1:0] addr_q;
  logic [SNAP_ADDR_W-1:0] addr2_q;

  // The word comes two cycles after its request
  always @(posedge clk_i) begin
    if (pending2_q) lmk_env_pkg::lmk_snap_reads::note(int'(addr2_q), rd_data_o);
    pending_q <= rst_ni && rd_req_i;
    addr_q <= rd_addr_i;
    pending2_q <= rst_ni && pending_q;
    addr2_q <= addr_q;
  end

endmodule

bind lmk_snap lmk_snap_probe snap_probe (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .rd_req_i (rd_req_i),
  .rd_addr_i(rd_addr_i),
  .rd_data_o(rd_data_o)
);
