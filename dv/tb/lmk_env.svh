class lmk_env;

  virtual lmk_tb_if   tb;
  virtual lmk_axil_if axil_vif;
  virtual lmk_axi_if  axi_vif;

  lmk_axil_driver     axil;
  lmk_axi_mem         mem;
  lmk_fe_driver       fe;
  lmk_sig_gen         gen;
  lmk_host            host;

  longint unsigned    max_cycles = 2_000_000;  // watchdog, tests may lower or raise it
  int unsigned        init_timeout = 20_000;

  function new(virtual lmk_tb_if tb, virtual lmk_axil_if axil_vif, virtual lmk_axi_if axi_vif);
    this.tb = tb;
    this.axil_vif = axil_vif;
    this.axi_vif = axi_vif;
    axil = new(axil_vif, tb);
    mem = new(axi_vif, tb);
    gen = new(tb);
    fe = new(tb, gen);
    host = new(axil, mem);
  endfunction

  // Reset falls 1 ns after time 0, so every flop sees a real edge even from a random start state
  task start();
    tb.rst_n = 1'b1;
    #1;
    tb.rst_n = 1'b0;
    tb.events <= '0;
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none
  endtask

  task reset(int unsigned cycles);
    @(posedge tb.clk);
    tb.rst_n <= 1'b0;
    axil.idle();
    repeat (cycles) @(posedge tb.clk);
    tb.rst_n <= 1'b1;
    host.rd_index = 0;
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge tb.clk);
  endtask

  function longint unsigned cycle();
    return tb.cycle;
  endfunction

  task wait_init();
    bit [31:0] status;
    bit [1:0] resp;
    longint unsigned start = tb.cycle;
    do begin
      axil.read(R_STATUS, status, resp);
      if (tb.cycle - start > 64'(init_timeout)) begin
        $error("env: STATUS.init_done not set %0d cycles after reset", init_timeout);
        return;
      end
    end while (!(resp == RESP_OKAY && status[0]));
  endtask

endclass
