interface lmk_axil_if (
  input logic clk,
  input logic rst_n
);

  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [2:0]  arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;

  // SLAVE SIDE CHECKS
  a_bvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    (bvalid && !bready) |=> (bvalid && $stable(bresp)))
    else $error("AXI-Lite: BVALID dropped or BRESP changed before BREADY");

  a_rvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    (rvalid && !rready) |=> (rvalid && $stable(rdata) && $stable(rresp)))
    else $error("AXI-Lite: RVALID dropped or R payload changed before RREADY");

  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({awready, wready, bvalid, arready, rvalid}))
    else $error("AXI-Lite: unknown handshake output");

  // No transfer may be accepted or issued while the top is in reset.
  // The first edge of a reset is left out, because the simulator may sample the start state there.
  logic reset_seen;

  always @(posedge clk) reset_seen <= !rst_n;

  a_quiet_in_reset: assert property (@(posedge clk)
    (!rst_n && reset_seen === 1'b1)
      |-> !((awvalid && awready) || (wvalid && wready) || bvalid || (arvalid && arready) || rvalid))
    else $error("AXI-Lite: handshake during reset (awready %b wready %b bvalid %b arready %b rvalid %b)", awready,
           wready, bvalid, arready, rvalid);

endinterface
