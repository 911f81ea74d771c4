class lmk_axi_burst;
  bit [31:0]       addr;
  int unsigned     number;         // order of the AW handshake, from 0
  bit [63:0]       data[8];
  bit [1:0]        resp;
  longint unsigned aw_cycle;
  longint unsigned aw_valid_cycle; // first cycle of its AWVALID
  longint unsigned b_cycle;        // cycle of the B handshake
  longint unsigned b_ready_cycle;  // earliest cycle for BVALID
endclass

class lmk_axi_mem;

  virtual lmk_axi_if vif;
  virtual lmk_tb_if  tb;

  // BACKPRESSURE AND RESPONSE KNOBS
  int unsigned aw_ready_percent = 100;  // chance of AWREADY in a cycle
  int unsigned w_ready_percent = 100;
  int unsigned b_delay_percent = 0;     // chance that a response is delayed
  int unsigned b_delay_max = 0;         // cycles of such a delay
  int unsigned b_hold_percent = 0;      // chance that BVALID waits a further cycle

  // Responses held by a test: while b_gate is set, a response is raised only while b_release is
  // above zero, and each one raised takes one from it. Set both at a falling edge, so the next
  // rising edge sees them.
  bit          b_gate;
  int unsigned b_release;

  bit [63:0]       words[bit [31:0]];   // sparse, keyed by the 8-byte aligned address
  bit [1:0]        errors[int unsigned];
  int unsigned     bursts;              // AW handshakes so far
  int unsigned     responses;           // B handshakes so far
  int unsigned     error_count;         // failed protocol checks
  lmk_axi_burst    done[$];             // every completed burst, in response order
  lmk_axi_burst    issued[$];           // every burst from its AW handshake, in issue order
  int unsigned     max_outstanding;

  local lmk_axi_burst aw_queue[$];
  local bit [63:0]    w_beats[$];
  local lmk_axi_burst b_queue[$];
  local lmk_axi_burst b_current;
  local int unsigned  w_count;
  local bit           aw_waiting;
  local longint unsigned aw_first;

  function new(virtual lmk_axi_if vif, virtual lmk_tb_if tb);
    this.vif = vif;
    this.tb = tb;
  endfunction

  // Bursts whose address is taken and whose response is not
  function int unsigned outstanding();
    return aw_queue.size() + b_queue.size() + (b_current != null ? 1 : 0);
  endfunction

  // Bursts whose data is complete and whose response is not yet raised
  function int unsigned held();
    return b_queue.size();
  endfunction

  function void inject_error(int unsigned burst_number, bit [1:0] resp);
    errors[burst_number] = resp;
  endfunction

  function bit [63:0] read64(bit [31:0] addr);
    bit [31:0] key = {addr[31:3], 3'b000};
    if (words.exists(key)) return words[key];
    return '0;
  endfunction

  function void write64(bit [31:0] addr, bit [63:0] value);
    words[{addr[31:3], 3'b000}] = value;
  endfunction

  function void fill(bit [31:0] addr, int unsigned bytes, bit [63:0] value);
    for (int unsigned k = 0; k < bytes; k += 8) write64(addr + k, value);
  endfunction

  local function void fail(string text);
    error_count++;
    $error("AXI memory: %s", text);
  endfunction

  local function void drive_idle();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
  endfunction

  local function bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        aw_queue.delete();
        w_beats.delete();
        b_queue.delete();
        b_current = null;
        w_count = 0;
        aw_waiting = 1'b0;
        drive_idle();
        continue;
      end
      step();
    end
  endtask

  local function void step();
    longint unsigned now = tb.cycle;

    // Address
    if (vif.awvalid && !aw_waiting) begin
      aw_waiting = 1'b1;
      aw_first = now;
    end
    if (vif.awvalid && vif.awready) begin
      lmk_axi_burst burst = new();
      burst.addr = vif.awaddr;
      burst.number = bursts++;
      burst.aw_cycle = now;
      burst.aw_valid_cycle = aw_first;
      aw_waiting = 1'b0;
      issued.push_back(burst);
      if (vif.awlen != 8'd7 || vif.awsize != 3'd3 || vif.awburst != 2'b01 || vif.awaddr[5:0] != 0)
        fail($sformatf("burst %0d: addr %h len %0d size %0d burst %0d", burst.number, vif.awaddr,
                       vif.awlen, vif.awsize, vif.awburst));
      aw_queue.push_back(burst);
    end

    // Data
    if (vif.wvalid && vif.wready) begin
      w_beats.push_back(vif.wdata);
      if (vif.wlast != (w_count == 7)) fail($sformatf("WLAST %0b on beat %0d", vif.wlast, w_count));
      w_count = (w_count + 1) % 8;
    end

    // Pair a complete burst with its address
    while (aw_queue.size() > 0 && w_beats.size() >= 8) begin
      lmk_axi_burst burst = aw_queue.pop_front();
      for (int k = 0; k < 8; k++) burst.data[k] = w_beats.pop_front();
      burst.resp = errors.exists(burst.number) ? errors[burst.number] : 2'b00;
      if (burst.resp == 2'b00)
        for (int k = 0; k < 8; k++) write64(burst.addr + 8 * k, burst.data[k]);
      burst.b_ready_cycle = now + 1 + (chance(b_delay_percent) ? 64'($urandom_range(b_delay_max)) : 64'd0);
      b_queue.push_back(burst);
    end
    if (aw_queue.size() + b_queue.size() > max_outstanding)
      max_outstanding = aw_queue.size() + b_queue.size();

    // Response
    if (b_current != null && vif.bvalid && vif.bready) begin
      b_current.b_cycle = now;
      done.push_back(b_current);
      responses++;
      b_current = null;
      vif.bvalid <= 1'b0;
    end
    if (b_current == null && b_queue.size() > 0 && b_queue[0].b_ready_cycle <= now &&
        (!b_gate || b_release > 0) && !chance(b_hold_percent)) begin
      if (b_gate) b_release--;
      b_current = b_queue.pop_front();
      vif.bvalid <= 1'b1;
      vif.bid <= 4'd0;
      vif.bresp <= b_current.resp;
    end

    vif.awready <= chance(aw_ready_percent);
    vif.wready <= chance(w_ready_percent);
  endfunction

endclass
