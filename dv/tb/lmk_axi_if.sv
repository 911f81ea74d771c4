interface lmk_axi_if (
  input logic clk,
  input logic rst_n
);

  logic        awvalid;
  logic        awready;
  logic [3:0]  awid;
  logic [31:0] awaddr;
  logic [7:0]  awlen;
  logic [2:0]  awsize;
  logic [1:0]  awburst;
  logic [3:0]  awcache;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [63:0] wdata;
  logic [7:0]  wstrb;
  logic        wlast;
  logic        bvalid;
  logic        bready;
  logic [3:0]  bid;
  logic [1:0]  bresp;

  // MASTER SIDE CHECKS
  a_aw_held: assert property (@(posedge clk) disable iff (!rst_n)
    (awvalid && !awready) |=> (awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awcache, awprot})))
    else $error("AXI: AWVALID dropped or AW payload changed before AWREADY");

  a_w_held: assert property (@(posedge clk) disable iff (!rst_n)
    (wvalid && !wready) |=> (wvalid && $stable({wdata, wstrb, wlast})))
    else $error("AXI: WVALID dropped or W payload changed before WREADY");

  a_aw_burst: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> (awaddr[5:0] == 6'd0 && awlen == 8'd7 && awsize == 3'd3 && awburst == 2'b01 && awid == 4'd0))
    else $error("AXI: burst is not a 64-byte aligned 8-beat INCR burst of ID 0");

  a_w_strobe: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid |-> (wstrb == 8'hFF))
    else $error("AXI: write strobe not all ones");

  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({awvalid, wvalid, bready}))
    else $error("AXI: unknown handshake output");

  // The first edge of a reset is left out, because the simulator may sample the start state there.
  logic reset_seen;

  always @(posedge clk) reset_seen <= !rst_n;

  a_quiet_in_reset: assert property (@(posedge clk)
    (!rst_n && reset_seen === 1'b1) |-> !(awvalid || wvalid || bready))
    else $error("AXI: valid or ready asserted during reset (awvalid %b wvalid %b bready %b)", awvalid, wvalid, bready);

endinterface
