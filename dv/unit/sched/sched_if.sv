// Signals of the scheduler unit testbench, with hooks into the context banks.
interface sched_if
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
(
    input logic clk_i
);

  logic                           rst_ni;
  logic                           glo_done;
  logic          [   BLOCK_W-1:0] gps_newest;
  logic          [   BLOCK_W-1:0] glo_newest;
  sched_time_t                    time_o;
  ctx_load_t     [NUM_ENGINE-1:0] load;
  ctx_store_t    [NUM_ENGINE-1:0] store;
  slot_req_t                      req;
  logic                           ready;
  slot_rsp_t                      rsp;
  slot_status_t  [  NUM_SLOT-1:0] status;
  slot_clear_t                    clear;
  sched_cfg_t                     cfg;
  sched_status_t                  sched_status;
  logic                           init_done;
  logic                           overrun;
  logic                           double_error;
  logic                           late;
  logic                           slot_stop;
  logic          [  NUM_SLOT-1:0] running;
  rate_commit_t                   rate_commit;
  logic                           rate_ready;
  commit_rsp_t                    rate_rsp;
  mode_commit_t                   mode_commit;
  logic                           mode_ready;
  commit_rsp_t                    mode_rsp;
  logic                           commit_refused;
  clone_req_t                     clone;
  clone_status_t                  clone_status;
  clone_event_t                   clone_event;
  logic                           clone_end;

  // Requests taken on the last rising edge, sampled there by the testbench top
  logic                           host_taken;
  logic                           rate_taken;
  logic                           mode_taken;

  // Error injection and memory view, served by the testbench top
  int                             inject_count;
  int                             inject_engine  [         $];
  int                             inject_addr    [         $];
  logic          [CTX_CODE_W-1:0] inject_mask    [         $];
  logic          [CTX_CODE_W-1:0] mem            [NUM_ENGINE] [BANK_WORDS];

endinterface
