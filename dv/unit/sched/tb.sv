// Unit testbench top of the slot scheduler.
module tb;
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import sched_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sched_if vif (.clk_i(clk));

  lmk_sched dut (
      .clk_i              (clk),
      .rst_ni             (vif.rst_ni),
      .glo_done_i         (vif.glo_done),
      .gps_newest_i       (vif.gps_newest),
      .glo_newest_i       (vif.glo_newest),
      .time_o             (vif.time_o),
      .load_o             (vif.load),
      .store_i            (vif.store),
      .slot_req_i         (vif.req),
      .slot_req_ready_o   (vif.ready),
      .slot_rsp_o         (vif.rsp),
      .slot_status_o      (vif.status),
      .slot_clear_i       (vif.clear),
      .cfg_i              (vif.cfg),
      .status_o           (vif.sched_status),
      .init_done_o        (vif.init_done),
      .overrun_o          (vif.overrun),
      .double_error_o     (vif.double_error),
      .late_o             (vif.late),
      .slot_stop_o        (vif.slot_stop),
      .slot_running_o     (vif.running),
      .rate_commit_i      (vif.rate_commit),
      .rate_commit_ready_o(vif.rate_ready),
      .rate_commit_rsp_o  (vif.rate_rsp),
      .mode_commit_i      (vif.mode_commit),
      .mode_commit_ready_o(vif.mode_ready),
      .mode_commit_rsp_o  (vif.mode_rsp),
      .commit_refused_o   (vif.commit_refused),
      .clone_i            (vif.clone),
      .clone_status_o     (vif.clone_status),
      .clone_event_o      (vif.clone_event),
      .clone_end_o        (vif.clone_end)
  );

  // HANDSHAKES
  // Sampled on the edge itself, because a port's ready depends on the other ports' valid.
  always @(posedge clk) begin
    vif.host_taken <= vif.req.valid && vif.ready;
    vif.rate_taken <= vif.rate_commit.valid && vif.rate_ready;
    vif.mode_taken <= vif.mode_commit.valid && vif.mode_ready;
  end

  // BANK HOOKS
  // Several injections can share one time step, so they wait in queues.
  always @(vif.inject_count) begin
    while (vif.inject_engine.size() > 0) begin
      int engine;
      int addr;
      logic [CTX_CODE_W-1:0] mask;
      engine = vif.inject_engine.pop_front();
      addr   = vif.inject_addr.pop_front();
      mask   = vif.inject_mask.pop_front();
      flip_word(engine, addr, mask);
    end
  end

  function automatic void flip_word(int engine, int addr, logic [CTX_CODE_W-1:0] mask);
    case (engine)
      0: dut.g_bank[0].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      1: dut.g_bank[1].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      2: dut.g_bank[2].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      3: dut.g_bank[3].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      4: dut.g_bank[4].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      5: dut.g_bank[5].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      6: dut.g_bank[6].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      7: dut.g_bank[7].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      8: dut.g_bank[8].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      9: dut.g_bank[9].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      10: dut.g_bank[10].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
      default: dut.g_bank[11].u_bank.u_ram.g_flops.mem_q[addr] ^= mask;
    endcase
  endfunction

  for (genvar engine = 0; engine < NUM_ENGINE; engine++) begin : g_hook

    always_comb begin
      for (int addr = 0; addr < BANK_WORDS; addr++) begin
        vif.mem[engine][addr] = dut.g_bank[engine].u_bank.u_ram.g_flops.mem_q[addr];
      end
    end
  end

  initial begin
    sched_env env;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    env = new(vif, seed);
    env.run();
    $finish;
  end


  // NO LOAD BEFORE INIT
  // Checked from the first cycle out of reset, which the design's own assertions leave out.
  always @(posedge clk) begin
    if (vif.rst_ni && !vif.init_done) begin
      for (int e = 0; e < NUM_ENGINE; e++) begin
        if (vif.load[e].valid) begin
          $error("load on engine %0d before the context memory is initialized", e);
        end
      end
    end
  end

  localparam longint unsigned WATCHDOG_DEFAULT = 64'd100_000;

  `include "lmk_watchdog.svh"

endmodule
