class lmk_axil_driver;

  virtual lmk_axil_if vif;
  virtual lmk_tb_if   tb;

  // DELAY KNOBS
  int unsigned delay_percent = 0;     // chance that a valid or ready waits
  int unsigned valid_delay_max = 0;   // cycles before AWVALID, WVALID or ARVALID
  int unsigned ready_delay_max = 0;   // cycles before BREADY or RREADY

  longint unsigned last_b_cycle;      // cycle in which BVALID of the last write was first high
  longint unsigned last_r_cycle;
  longint unsigned last_aw_cycle;     // cycle of the last AW handshake
  longint unsigned last_w_cycle;
  longint unsigned last_ar_cycle;

  local semaphore write_lock;
  local semaphore read_lock;

  function new(virtual lmk_axil_if vif, virtual lmk_tb_if tb);
    this.vif = vif;
    this.tb = tb;
    write_lock = new(1);
    read_lock = new(1);
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.awaddr <= '0;
    vif.awprot <= '0;
    vif.wvalid <= 1'b0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.bready <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr <= '0;
    vif.arprot <= '0;
    vif.rready <= 1'b0;
  endfunction

  // Drop any access in progress, for a reset in mid-traffic
  function void abort();
    write_lock = new(1);
    read_lock = new(1);
    idle();
  endfunction

  function int unsigned pick(int unsigned max);
    if (max == 0 || ($urandom_range(99) >= delay_percent)) return 0;
    return $urandom_range(max);
  endfunction

  task write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strb = 4'hF);
    int unsigned ready_wait;
    bit seen;

    write_lock.get();
    fork
      begin
        repeat (pick(valid_delay_max)) @(posedge vif.clk);
        vif.awvalid <= 1'b1;
        vif.awaddr <= addr;
        vif.awprot <= 3'b000;
        do @(posedge vif.clk); while (!vif.awready);
        last_aw_cycle = tb.cycle;
        vif.awvalid <= 1'b0;
      end
      begin
        repeat (pick(valid_delay_max)) @(posedge vif.clk);
        vif.wvalid <= 1'b1;
        vif.wdata <= data;
        vif.wstrb <= strb;
        do @(posedge vif.clk); while (!vif.wready);
        last_w_cycle = tb.cycle;
        vif.wvalid <= 1'b0;
      end
    join

    // Response
    ready_wait = pick(ready_delay_max);
    seen = 1'b0;
    if (ready_wait == 0) vif.bready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.bvalid && !seen) begin
        seen = 1'b1;
        last_b_cycle = tb.cycle;
      end
      if (vif.bvalid && vif.bready) break;
      if (seen) begin
        if (ready_wait > 0) ready_wait--;
        if (ready_wait == 0) vif.bready <= 1'b1;
      end
    end
    resp = vif.bresp;
    vif.bready <= 1'b0;
    write_lock.put();
  endtask

  task read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned ready_wait;
    bit seen;

    read_lock.get();
    repeat (pick(valid_delay_max)) @(posedge vif.clk);
    vif.arvalid <= 1'b1;
    vif.araddr <= addr;
    vif.arprot <= 3'b000;
    do @(posedge vif.clk); while (!vif.arready);
    last_ar_cycle = tb.cycle;
    vif.arvalid <= 1'b0;

    ready_wait = pick(ready_delay_max);
    seen = 1'b0;
    if (ready_wait == 0) vif.rready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.rvalid && !seen) begin
        seen = 1'b1;
        last_r_cycle = tb.cycle;
      end
      if (vif.rvalid && vif.rready) break;
      if (seen) begin
        if (ready_wait > 0) ready_wait--;
        if (ready_wait == 0) vif.rready <= 1'b1;
      end
    end
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
    read_lock.put();
  endtask

endclass
