// Types and constants private to the scheduler and its context banks.
package lmk_sched_pkg;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;

  // PORT SCHEDULE
  // Cycles of each phase, counted like time_o.cycle.
  localparam int unsigned LOAD_READ_FIRST = 2;
  localparam int unsigned LOAD_READ_LAST = LOAD_READ_FIRST + CTX_WORDS - 1;
  localparam int unsigned SHARED_FIRST = LOAD_READ_LAST + 2;  // first cycle open to the shared agent
  localparam int unsigned ROUND_W = PHASE_W + CYCLE_W;

  // SECDED CODE
  // The column of data bit i is the i-th byte of weight 3 in ascending order, then the bytes of
  // weight 5 in ascending order. Check bit j has column 1 << j.
  function automatic logic [CTX_CHECK_W-1:0][CTX_WORD_W-1:0] secded_rows();
    logic [CTX_CHECK_W-1:0][CTX_WORD_W-1:0] rows;
    logic [7:0] value;
    int unsigned column;
    rows   = '0;
    column = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int code = 0; code < 256; code++) begin
        value = 8'(code);
        if ($countones(value) == weight && column < CTX_WORD_W) begin
          for (int row = 0; row < CTX_CHECK_W; row++) begin
            rows[row][column] = value[row];
          end
          column++;
        end
      end
    end
    return rows;
  endfunction

  localparam logic [CTX_CHECK_W-1:0][CTX_WORD_W-1:0] SECDED_ROWS = secded_rows();

  // SLOT NUMBERING
  function automatic logic [PHASE_W-1:0] slot_phase(input logic [SLOT_W-1:0] slot);
    if (slot >= SLOT_W'(3 * NUM_ENGINE)) return PHASE_W'(3);
    if (slot >= SLOT_W'(2 * NUM_ENGINE)) return PHASE_W'(2);
    if (slot >= SLOT_W'(NUM_ENGINE)) return PHASE_W'(1);
    return PHASE_W'(0);
  endfunction

  function automatic logic [ENGINE_W-1:0] slot_engine(input logic [SLOT_W-1:0] slot);
    logic [SLOT_W-1:0] offset;
    offset = SLOT_W'(slot_phase(slot)) * SLOT_W'(NUM_ENGINE);
    return ENGINE_W'(slot - offset);
  endfunction

  // BANK TIMING
  typedef struct packed {
    logic                   init;         // write a zero codeword at init_addr
    logic [BANK_ADDR_W-1:0] init_addr;
    logic                   load_read;    // cycles LOAD_READ_FIRST to LOAD_READ_LAST of a round
    logic                   load_first;
    logic [CTX_ADDR_W-1:0]  load_word;
    logic [PHASE_W-1:0]     load_phase;   // phase of the slots being loaded
    logic                   deliver;      // load_o is registered on this edge
    logic                   shared_open;  // the shared agent may start an access
  } bank_ctl_t;

  // SHARED AGENT
  // One host or scrub access at a time, to one bank.
  typedef enum logic [1:0] {
    AGENT_READ   = 2'd0,  // read, write back if corrected
    AGENT_MODIFY = 2'd1,  // read, merge under the mask, write
    AGENT_WRITE  = 2'd2,  // write the whole word
    AGENT_SCRUB  = 2'd3   // as read, skipped for state words of a held slot
  } agent_kind_e;

  typedef struct packed {
    logic                  valid;
    agent_kind_e           kind;
    logic [ENGINE_W-1:0]   engine;
    logic [PHASE_W-1:0]    phase;
    logic [CTX_ADDR_W-1:0] word;
    logic [CTX_WORD_W-1:0] wdata;
    logic [CTX_WORD_W-1:0] wmask;
  } agent_req_t;

  typedef struct packed {
    logic                  done;
    logic [CTX_WORD_W-1:0] rdata;
    logic                  corrected;
    logic                  uncorrectable;
    logic                  skipped;
  } agent_rsp_t;

  // DECODE RESULT
  typedef struct packed {
    logic               valid;
    logic [PHASE_W-1:0] phase;
    logic               corrected;
    logic               uncorrectable;
  } bank_err_t;

  // HOST ACTIONS ON THE LIFECYCLE
  typedef struct packed {
    logic              arm;
    logic              disable_req;
    logic              commit_rate;
    logic              commit_mode;
    logic              refused;
    logic              hardware;     // commit from the loops or bit synchronization
    logic [SLOT_W-1:0] slot;
    logic              rate_hw;
    logic              mode_hw;
    band_e             band;
  } host_life_t;

  // REQUEST SEQUENCER OWNERS
  typedef enum logic [1:0] {
    OWNER_HOST  = 2'd0,
    OWNER_RATE  = 2'd1,
    OWNER_MODE  = 2'd2,
    OWNER_CLONE = 2'd3
  } seq_owner_e;

  // CLONE ACCESSES
  // A read of the source's PARAM word, or the eight writes and the arm of the target.
  typedef struct packed {
    logic              valid;
    logic              write;
    logic [SLOT_W-1:0] slot;
  } clone_seq_req_t;

  typedef struct packed {
    logic                  done;   // one-cycle pulse on the edge that takes effect
    logic                  armed;  // the target was at rest and is armed
    logic                  error;  // the read found an uncorrectable word
    logic [CTX_WORD_W-1:0] rdata;
  } clone_seq_rsp_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
  } clone_reserve_t;

  // LIFECYCLE VIEW OF ONE SLOT
  typedef struct packed {
    slot_state_e      state;
    logic             load;          // loaded this round: armed, running or fault report due
    logic             disable_req;
    logic             fault_report;
    logic [GEN_W-1:0] generation;
    logic             rate_copy;
    logic             mode_copy;
    logic             rate_pending;
    logic             mode_pending;
    logic             rate_hw;
    logic             mode_hw;
    band_e            band;          // taken at arm, for the clone's epoch test
  } slot_life_t;

endpackage
