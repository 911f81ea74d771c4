`timescale 1ns / 1ps

module tb_top;

  import lmk_env_pkg::*;
  import lmk_tests_pkg::*;

  logic clk = 1'b0;

  always #6.25 clk = ~clk;

  lmk_tb_if   tb_if (.clk(clk));
  lmk_axil_if axil_if (.clk(clk), .rst_n(tb_if.rst_n));
  lmk_axi_if  axi_if (.clk(clk), .rst_n(tb_if.rst_n));

  lmk_top dut (
    .clk_i           (clk),
    .rst_ni          (tb_if.rst_n),
    .fe_valid_i      (tb_if.fe_valid),
    .fe_i_i          (tb_if.fe_i),
    .fe_q_i          (tb_if.fe_q),
    .fe_gain_o       (tb_if.fe_gain),
    .s_axil_awvalid_i(axil_if.awvalid),
    .s_axil_awready_o(axil_if.awready),
    .s_axil_awaddr_i (axil_if.awaddr),
    .s_axil_awprot_i (axil_if.awprot),
    .s_axil_wvalid_i (axil_if.wvalid),
    .s_axil_wready_o (axil_if.wready),
    .s_axil_wdata_i  (axil_if.wdata),
    .s_axil_wstrb_i  (axil_if.wstrb),
    .s_axil_bvalid_o (axil_if.bvalid),
    .s_axil_bready_i (axil_if.bready),
    .s_axil_bresp_o  (axil_if.bresp),
    .s_axil_arvalid_i(axil_if.arvalid),
    .s_axil_arready_o(axil_if.arready),
    .s_axil_araddr_i (axil_if.araddr),
    .s_axil_arprot_i (axil_if.arprot),
    .s_axil_rvalid_o (axil_if.rvalid),
    .s_axil_rready_i (axil_if.rready),
    .s_axil_rdata_o  (axil_if.rdata),
    .s_axil_rresp_o  (axil_if.rresp),
    .m_axi_awvalid_o (axi_if.awvalid),
    .m_axi_awready_i (axi_if.awready),
    .m_axi_awid_o    (axi_if.awid),
    .m_axi_awaddr_o  (axi_if.awaddr),
    .m_axi_awlen_o   (axi_if.awlen),
    .m_axi_awsize_o  (axi_if.awsize),
    .m_axi_awburst_o (axi_if.awburst),
    .m_axi_awcache_o (axi_if.awcache),
    .m_axi_awprot_o  (axi_if.awprot),
    .m_axi_wvalid_o  (axi_if.wvalid),
    .m_axi_wready_i  (axi_if.wready),
    .m_axi_wdata_o   (axi_if.wdata),
    .m_axi_wstrb_o   (axi_if.wstrb),
    .m_axi_wlast_o   (axi_if.wlast),
    .m_axi_bvalid_i  (axi_if.bvalid),
    .m_axi_bready_o  (axi_if.bready),
    .m_axi_bid_i     (axi_if.bid),
    .m_axi_bresp_i   (axi_if.bresp),
    .s_axis_aid_tvalid_i(tb_if.aid_tvalid),
    .s_axis_aid_tready_o(tb_if.aid_tready),
    .s_axis_aid_tdata_i (tb_if.aid_tdata),
    .s_axis_aid_tlast_i (tb_if.aid_tlast),
    .irq_o           (tb_if.irq),
    .pps_o           (tb_if.pps),
    .event_i         (tb_if.events)
  );

  lmk_env env;

  initial begin
    string name;
    int unsigned seed;
    longint unsigned limit;
    bit limit_given;
    bit found;

    if (!$value$plusargs("TEST=%s", name)) name = "";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    limit_given = $value$plusargs("MAX_CYCLES=%d", limit);

    env = new(tb_if, axil_if, axi_if);
    if (limit_given) env.max_cycles = limit;
    env.start();

    fork
      begin
        found = 1'b0;
        if (name.substr(0, 3) == "sys_") lmk_sys_tests::run(name, env, found);
`ifndef LMK_NO_TRACK
        else if (name.substr(0, 5) == "track_") begin
          lmk_track_tests::run(name, env, found);
          if (!found) lmk_loop_tests::run(name, env, found);
          if (!found) lmk_dfe_tests::run(name, env, found);
          if (!found) lmk_att_tests::run(name, env, found);
        end
        else if (name.substr(0, 4) == "loop_") begin
          lmk_loop_tests::run(name, env, found);
          if (!found) lmk_lock_tests::run(name, env, found);
        end
        else if (name.substr(0, 3) == "acq_") lmk_acq_tests::run(name, env, found);
        else if (name.substr(0, 6) == "target_") lmk_target_tests::run(name, env, found);
        else if (name.substr(0, 3) == "aid_") lmk_aid_tests::run(name, env, found);
`endif
      end
      begin
        forever begin
          @(posedge clk);
          if (limit_given) env.max_cycles = limit;
          if (tb_if.cycle > env.max_cycles) begin
            lmk_fail($sformatf("watchdog: %s still running after %0d cycles", name, tb_if.cycle));
            $fatal(1, "watchdog expired");
          end
        end
      end
    join_any
    disable fork;

    if (!found) $fatal(1, "unknown test '%s'", name);
    $display("simulated %0d cycles (%0.3f ms)", tb_if.cycle, real'(tb_if.cycle) * 12.5e-6);
    // A failing test still ends with $finish, so that its coverage is written; the runner fails it
    // on the error line.
    if (lmk_errors > 0 || env.mem.error_count > 0 || env.host.bad_responses > 0)
      $display("%%Error: TEST FAILED: %s (%0d errors)", name, lmk_errors + env.mem.error_count
               + env.host.bad_responses);
    else $display("TEST PASSED: %s", name);
    $finish;
  end

  // PROVED PROPERTIES
  // The checkers of the formal proofs run as concurrent assertions in every top-level test.
  lmk_formal_bind u_formal_bind ();

endmodule
