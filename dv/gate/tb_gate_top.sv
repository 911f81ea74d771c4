// Top-level bench with a check that every control output is known once reset ends.
`timescale 1ns / 1ps

module tb_gate_top;

  tb_top bench ();

  // CONTROL OUTPUTS
  // Handshakes, interrupts, the pulse per second and the gain words. Addresses, data, strobes and
  // responses count only under their valid, so they are left out.
  localparam int unsigned CONTROL_W = 4 * 6 + 5 + 3 + 1 + 4 + 1;

  logic [CONTROL_W-1:0] control;

  assign control = {
    bench.tb_if.fe_gain,
    bench.axil_if.awready,
    bench.axil_if.wready,
    bench.axil_if.bvalid,
    bench.axil_if.arready,
    bench.axil_if.rvalid,
    bench.axi_if.awvalid,
    bench.axi_if.wvalid,
    bench.axi_if.bready,
    bench.tb_if.aid_tready,
    bench.tb_if.irq,
    bench.tb_if.pps
  };

  // CHECK
  // Armed by the first rising edge of the reset, and sampled half a cycle after each clock edge.
  bit          armed;
  int unsigned checked;
  int unsigned unknown;

  always @(posedge bench.tb_if.rst_n) armed <= 1'b1;

  always @(negedge bench.clk) begin
    if (armed) begin
      checked <= checked + 1;
      if ($isunknown(control)) begin
        unknown <= unknown + 1;
        if (unknown < 10) begin
          $error("control outputs unknown %0d cycles after reset: %b", checked, control);
        end
      end
    end
  end

  final begin
    $display("control outputs: %0d cycles after reset, %0d with an unknown bit", checked, unknown);
    if (checked == 0) $error("control outputs: reset never ended");
  end

endmodule
