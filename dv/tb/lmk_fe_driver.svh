class lmk_fe_listener;
  virtual function void on_strobe(longint unsigned cycle, longint unsigned index, bit [3:0] valid,
                                  bit [3:0] i[4], bit [3:0] q[4]);
  endfunction
endclass

class lmk_fe_driver;

  virtual lmk_tb_if tb;
  lmk_sample_source source;
  lmk_fe_listener   listeners[$];

  // STROBE KNOBS
  int unsigned      period = 2;          // cycles between strobes
  int               late_antenna = -1;   // lags the others by a cycle, never the master antenna
  int unsigned      stuck_cycles;        // hold the next strobe high this many cycles

  // Input samples are counted from the first master strobe at the pins in a cycle at least this
  // many cycles after rst_n rises, which covers the reset synchronizer of the top.
  int unsigned      reset_latency = 2;

  // The top registers the front-end pins, so every unit sees a strobe this many cycles after the
  // pin, and listeners get the cycle of the registered strobe.
  int unsigned      pin_delay = 1;

  longint unsigned  strobes;             // master strobes since reset
  longint unsigned  strobes_total;       // master strobes since time 0

  local int unsigned since_reset;

  function new(virtual lmk_tb_if tb, lmk_sample_source source = null);
    this.tb = tb;
    this.source = source;
  endfunction

  function void add_listener(lmk_fe_listener listener);
    listeners.push_back(listener);
  endfunction

  function void stick(int unsigned cycles);
    stuck_cycles = cycles;
  endfunction

  task run();
    int unsigned phase = 0;
    int unsigned stuck_left = 0;
    bit [3:0] valid = '0;
    bit [3:0] late_valid = '0;
    tb.fe_valid <= '0;
    tb.fe_i <= '0;
    tb.fe_q <= '0;
    forever begin
      bit strobe;
      @(posedge tb.clk);

      if (!tb.rst_n) since_reset = 0;
      else if (since_reset < reset_latency + 1) since_reset++;
      if (!tb.rst_n) strobes = 0;

      // Strobe pattern for the next cycle
      if (stuck_left > 0) begin
        strobe = 1'b1;
        stuck_left--;
        phase = 0;
      end else if (stuck_cycles > 0 && phase == period - 1) begin
        strobe = 1'b1;
        stuck_left = stuck_cycles - 1;
        stuck_cycles = 0;
        phase = 0;
      end else begin
        phase = (phase + 1) % period;
        strobe = (phase == 0);
      end

      valid = {4{strobe}};
      if (late_antenna >= 0) valid[late_antenna] = late_valid[late_antenna];
      late_valid = {4{strobe}};

      if (strobe) begin
        bit [3:0] i[4];
        bit [3:0] q[4];
        bit counted = tb.rst_n && since_reset >= reset_latency;
        if (source != null) begin
          source.index = counted ? strobes : 0;
          source.next(i, q);
        end else begin
          foreach (i[a]) begin
            i[a] = '0;
            q[a] = '0;
          end
        end
        strobes_total++;
        for (int a = 0; a < 4; a++) begin
          tb.fe_i[a] <= i[a];
          tb.fe_q[a] <= q[a];
        end
        if (counted) begin
          foreach (listeners[l]) listeners[l].on_strobe(tb.cycle + 1 + pin_delay, strobes, valid, i, q);
          strobes++;
        end
      end

      tb.fe_valid <= valid;
    end
  endtask

endclass
