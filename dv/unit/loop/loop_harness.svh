// Unit hookup of lmk_loop, the scheduler's answer to its commits and the register read, shared
// by the loop benches. The including bench defines fail(), refuse_commit(), response_delay() and
// commit_taken(), and calls answer_response() and answer_accept() once per rising edge in that
// order.

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "lmk_watchdog.svh"

  dump_t        dump;
  logic         dump_take;
  clone_event_t clone;
  loop_cfg_t    cfg;
  rate_commit_t commit;
  logic         commit_ready;
  commit_rsp_t  commit_rsp;
  unit_req_t    reg_req;
  logic         reg_ready;
  unit_rsp_t    reg_rsp;
  logic         init_done;
  logic         lock_lost;
  logic         overflow;
  logic [NUM_SLOT-1:0] slot_lock;

  // Aiding drain port, idle unless a bench drives it
  aid_wr_t                            aid_wr = '0;
  logic                               aid_wr_ready;
  logic [NUM_SLOT-1:0][AID_GEN_W-1:0] aid_gen = '0;
  aid_cfg_t                           aid_cfg = '{max_age: 16'd100};
  logic                               aid_stale;

  lmk_loop dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dump_i         (dump),
      .dump_take_i    (dump_take),
      .clone_i        (clone),
      .cfg_i          (cfg),
      .commit_o       (commit),
      .commit_ready_i (commit_ready),
      .commit_rsp_i   (commit_rsp),
      .reg_req_i      (reg_req),
      .reg_req_ready_o(reg_ready),
      .reg_rsp_o      (reg_rsp),
      .init_done_o    (init_done),
      .lock_lost_o    (lock_lost),
      .overflow_o     (overflow),
      .slot_lock_o    (slot_lock),
      .aid_wr_i       (aid_wr),
      .aid_wr_ready_o (aid_wr_ready),
      .aid_gen_i      (aid_gen),
      .aid_cfg_i      (aid_cfg),
      .aid_stale_o    (aid_stale)
  );

  // SCHEDULER'S COMMIT ANSWER
  // Ready is random with the given percentage. Every accepted commit gets one response pulse,
  // response_delay() + 1 cycles after its acceptance, refused as refuse_commit() decides.
  int unsigned     ready_percent = 100;
  longint unsigned cycle_count = 0;
  longint unsigned last_rsp_cycle = 0;  // first cycle with the last response on the port
  int              rsp_wait = -1;       // cycles to the owed response, -1 for none
  bit              rsp_refused = 1'b0;

  always @(negedge clk) commit_ready <= $urandom_range(99) < ready_percent;

  task automatic answer_response();
    commit_rsp <= '0;
    if (!rst_n) begin
      rsp_wait = -1;
    end else begin
      if (rsp_wait == 0) begin
        commit_rsp.valid <= 1'b1;
        commit_rsp.refused <= rsp_refused;
        last_rsp_cycle = cycle_count + 1;
      end
      if (rsp_wait >= 0) rsp_wait--;
    end
  endtask

  task automatic answer_accept();
    if (rst_n && commit.valid && commit_ready) begin
      if (rsp_wait >= 0) fail("commit accepted while a response is still owed");
      rsp_refused = refuse_commit(commit);
      rsp_wait = int'(response_delay(rsp_refused));
      commit_taken(commit);
    end
  endtask

  // DUMP DRIVER
  // One dump, taken on the rising edge between two falling edges.
  task automatic send(input dump_t item);
    @(negedge clk);
    dump = item;
    dump_take = 1'b1;
    @(negedge clk);
    dump = '0;
    dump_take = 1'b0;
  endtask

  // REGISTER READ
  // One read of a slot's loop word, failed when the unit answers with an error.
  task automatic read_word(input int unsigned slot, input int unsigned word, output logic [31:0] data);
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
    data = reg_rsp.rdata;
    if (reg_rsp.error) fail($sformatf("read of slot %0d word %0d answered an error", slot, word));
  endtask
