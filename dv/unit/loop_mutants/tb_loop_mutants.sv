// Directed testbench of the loops' slot initialization and its lock flags.
module tb_loop_mutants;
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;

  localparam longint unsigned WATCHDOG_DEFAULT = 100_000;
  localparam int unsigned SETTLE_CYCLES = 400;  // above LOOP_COMMIT_CYCLES and one dump
  localparam int unsigned STAGE_PRIME = 2;
  localparam int unsigned STAGE_TRACK = 3;

  int errors = 0;
  int unsigned commits_seen = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  `include "loop/loop_harness.svh"

  // COMMIT ANSWERS
  // Every commit is applied at once.
  function automatic bit refuse_commit(rate_commit_t c);
    return 1'b0;
  endfunction

  function automatic int unsigned response_delay(bit refused);
    return 0;
  endfunction

  function automatic void commit_taken(rate_commit_t c);
    commits_seen++;
  endfunction

  always @(posedge clk) begin
    cycle_count++;
    answer_response();
    answer_accept();
  end

  // DRIVERS
  task automatic send(input dump_t item);
    @(negedge clk);
    dump = item;
    dump_take = 1'b1;
    @(negedge clk);
    dump = '0;
    dump_take = 1'b0;
  endtask

  task automatic read_word(input int slot, input int word, output logic [31:0] rdata);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.slot  = SLOT_W'(slot);
    reg_req.word  = 4'(word);
    reg_req.write = 1'b0;
    reg_req.wdata = '0;
    do @(posedge clk); while (!reg_ready);
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.valid) @(posedge clk);
    rdata = reg_rsp.rdata;
    if (reg_rsp.error) fail($sformatf("read of slot %0d word %0d answered an error", slot, word));
  endtask

  // A strong prompt on the I rail alone, 1 ms integrations on the given epoch
  function automatic dump_t clean_dump(input int slot, input int generation, input int epoch);
    dump_t d;
    d = '0;
    d.valid = 1'b1;
    d.kind = DUMP_KIND_DUMP;
    d.slot = SLOT_W'(slot);
    d.generation = GEN_W'(generation);
    d.band = BAND_GPS;
    d.epoch = EPOCH_W'(epoch);
    d.int_len = LEN_W'(1);
    d.profile = '0;
    d.carr_rate = 32'd429497;
    d.code_rate = 32'd439374970;
    d.setting.rate_hw = 1'b1;
    d.setting.int_len = LEN_W'(1);
    d.total.p_i = 30000;
    d.total.e_i = 15000;
    d.total.l_i = 15000;
    return d;
  endfunction

  // LOOP_LOCK: phase lock 0, power lock 1, lost 2, stage 5:4, loss timer 31:16
  task automatic check_initialized(input int slot, input string where);
    logic [31:0] lock;
    read_word(slot, 0, lock);
    if (lock[2:0] != 3'b000) fail($sformatf("%s: lock flags %b after the initializing dump", where, lock[2:0]));
    if (lock[5:4] != 2'(STAGE_PRIME)) fail($sformatf("%s: stage %0d after the initializing dump", where, lock[5:4]));
    if (lock[31:16] != 16'd0) fail($sformatf("%s: loss timer %0d after the initializing dump", where, lock[31:16]));
  endtask

  initial begin
    logic [31:0] lock;
    int epoch;

    // Profile 0 has a lock threshold of 0, so every tracking dump is in power lock.
    cfg = '0;
    cfg.profile[0].pll_order = 2'd2;
    cfg.profile[0].fll = 1'b1;
    cfg.profile[0].pll_k[0] = 32'd762921;
    cfg.profile[0].pll_k[1] = 32'd942405;
    cfg.profile[0].fll_k[0] = 32'd64949878;
    cfg.profile[0].dll_k = 32'd879609;
    cfg.profile[0].loss_time = 16'd100;

    rst_n = 1'b0;
    dump = '0;
    dump_take = 1'b0;
    clone = '0;
    reg_req = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (init_done);

    // An empty slot is initialized by its first dump.
    epoch = 1000;
    send(clean_dump(3, 1, epoch));
    repeat (SETTLE_CYCLES) @(posedge clk);
    check_initialized(3, "first dump");

    // Tracking dumps with a clean prompt set both lock flags.
    for (int k = 1; k <= 8; k++) begin
      send(clean_dump(3, 1, epoch + k));
      repeat (SETTLE_CYCLES) @(posedge clk);
    end
    read_word(3, 0, lock);
    if (lock[1:0] != 2'b11) fail($sformatf("lock flags %b after eight clean tracking dumps", lock[1:0]));
    if (lock[5:4] != 2'(STAGE_TRACK)) fail($sformatf("stage %0d after eight tracking dumps", lock[5:4]));

    // A newer generation initializes the locked slot again and clears its flags.
    send(clean_dump(3, 2, epoch + 20));
    repeat (SETTLE_CYCLES) @(posedge clk);
    check_initialized(3, "newer generation");

    if (commits_seen != 10) fail($sformatf("%0d commits for 10 dumps", commits_seen));
    if (errors == 0) $display("TEST PASSED: unit_loop_mutants");
    else $display("TEST FAILED: unit_loop_mutants with %0d errors", errors);
    $finish;
  end

endmodule
