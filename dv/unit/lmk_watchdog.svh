  // CYCLE WATCHDOG
  // Counts clk edges against +MAX_CYCLES or WATCHDOG_DEFAULT, which the including module defines.
  longint unsigned watchdog_cycles;
  longint unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", watchdog_limit)) begin
      watchdog_limit = WATCHDOG_DEFAULT;
    end
    watchdog_cycles = 0;
    forever begin
      @(posedge clk);
      watchdog_cycles++;
      if (watchdog_cycles > watchdog_limit) begin
        $error("cycle watchdog: no end after %0d cycles", watchdog_limit);
        $finish;
      end
    end
  end

  final $display("cycles simulated: %0d", watchdog_cycles);
