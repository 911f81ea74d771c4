// Unit testbench of the dump and latch arbiters.
`timescale 1ns / 1ps

module arb_tb;

  import lmk_pkg::*;

  localparam int unsigned PER_ENGINE = 400;

  logic                    clk;
  logic                    rst_n;

  dump_t  [NUM_ENGINE-1:0] dump_in;
  logic   [NUM_ENGINE-1:0] dump_ready_up;
  dump_t                   dump_out;
  logic                    dump_ready_down;
  latch_t [NUM_ENGINE-1:0] latch_in;
  logic   [NUM_ENGINE-1:0] latch_ready_up;
  latch_t                  latch_out;
  logic                    latch_ready_down;

  lmk_hold_arb #(
      .item_t(dump_t)
  ) u_dump (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .item_i (dump_in),
      .ready_o(dump_ready_up),
      .item_o (dump_out),
      .ready_i(dump_ready_down)
  );

  lmk_hold_arb #(
      .item_t(latch_t)
  ) u_latch (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .item_i (latch_in),
      .ready_o(latch_ready_up),
      .item_o (latch_out),
      .ready_i(latch_ready_down)
  );

  initial clk = 1'b0;
  always #6.25 clk = !clk;

  int sent_dump[NUM_ENGINE];
  int sent_latch[NUM_ENGINE];
  int got_dump[NUM_ENGINE];
  int got_latch[NUM_ENGINE];
  int wait_dump[NUM_ENGINE];
  int worst_wait;
  int errors;
  int ready_pct;
  int offer_pct;

  bit [NUM_ENGINE-1:0] dump_taken;
  bit [NUM_ENGINE-1:0] latch_taken;

  // HANDSHAKES ON THE RISING EDGE
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NUM_ENGINE; e++) begin
        dump_taken[e]  = dump_in[e].valid && dump_ready_up[e];
        latch_taken[e] = latch_in[e].valid && latch_ready_up[e];
      end
      // Sink: entries of one engine arrive in order and exactly once
      if (dump_out.valid && dump_ready_down) begin
        if (dump_out.sample_time != 64'(got_dump[dump_out.slot])) begin
          $error("dump of engine %0d out of order: %0d, expected %0d", dump_out.slot,
                 dump_out.sample_time, got_dump[dump_out.slot]);
          errors++;
        end
        got_dump[dump_out.slot]++;
      end
      if (latch_out.valid && latch_ready_down) begin
        if (latch_out.tic_number != 16'(got_latch[latch_out.slot])) begin
          $error("latch of engine %0d out of order", latch_out.slot);
          errors++;
        end
        got_latch[latch_out.slot]++;
      end
    end
  end

  // Sources follow the holding-register rule: valid stays until ready, then maybe a new entry
  always @(negedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NUM_ENGINE; e++) begin
        if (dump_taken[e]) begin
          dump_in[e].valid = 1'b0;
          sent_dump[e]++;
        end
        if (dump_in[e].valid) begin
          wait_dump[e]++;
          if (wait_dump[e] > worst_wait) worst_wait = wait_dump[e];
        end
        if (!dump_in[e].valid && sent_dump[e] < PER_ENGINE && ($urandom % 100) < offer_pct) begin
          dump_in[e] = '0;
          dump_in[e].valid = 1'b1;
          dump_in[e].slot = 6'(e);
          dump_in[e].sample_time = 64'(sent_dump[e]);
          dump_in[e].total.p_i = $urandom;
          wait_dump[e] = 0;
        end
        if (latch_taken[e]) begin
          latch_in[e].valid = 1'b0;
          sent_latch[e]++;
        end
        if (!latch_in[e].valid && sent_latch[e] < PER_ENGINE && ($urandom % 100) < offer_pct) begin
          latch_in[e] = '0;
          latch_in[e].valid = 1'b1;
          latch_in[e].slot = 6'(e);
          latch_in[e].tic_number = 16'(sent_latch[e]);
          latch_in[e].carr_frac = $urandom;
        end
      end
      dump_taken = '0;
      latch_taken = '0;
      dump_ready_down = ($urandom % 100) < ready_pct;
      latch_ready_down = ($urandom % 100) < ready_pct;
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    worst_wait = 0;
    dump_in = '0;
    latch_in = '0;
    dump_ready_down = 1'b0;
    latch_ready_down = 1'b0;
    ready_pct = 100;
    offer_pct = 100;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    // Saturated phase: every engine always offers, the sink always takes
    repeat (2000) @(posedge clk);
    // With all twelve waiting and the sink always ready, nobody waits more than twelve cycles
    $display("worst wait at full load %0d cycles", worst_wait);
    if (worst_wait > NUM_ENGINE) begin
      $error("an engine waited %0d cycles with the sink always ready", worst_wait);
      errors++;
    end
    ready_pct = 60;
    offer_pct = 30;
    repeat (40000) @(posedge clk);
    ready_pct = 100;
    repeat (200) @(posedge clk);
    for (int e = 0; e < NUM_ENGINE; e++) begin
      if (got_dump[e] != PER_ENGINE || got_latch[e] != PER_ENGINE) begin
        $error("engine %0d: %0d dumps and %0d latches of %0d", e, got_dump[e], got_latch[e],
               PER_ENGINE);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end


  localparam longint unsigned WATCHDOG_DEFAULT = 64'd200_000;

  `include "lmk_watchdog.svh"

endmodule
