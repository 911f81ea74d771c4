// Slot context layout: eight 64-bit words per slot, each SECDED coded in the memory.
package lmk_ctx_pkg;

  import lmk_pkg::*;

  localparam int unsigned CTX_WORDS = 8;
  localparam int unsigned CTX_WORD_W = 64;
  localparam int unsigned CTX_CHECK_W = 8;
  localparam int unsigned CTX_CODE_W = CTX_WORD_W + CTX_CHECK_W;
  localparam int unsigned CTX_ADDR_W = 3;
  localparam int unsigned SLOTS_PER_BANK = NUM_PHASE;
  localparam int unsigned BANK_WORDS = SLOTS_PER_BANK * CTX_WORDS;
  localparam int unsigned BANK_ADDR_W = 5;

  // WORD INDEX
  typedef enum logic [CTX_ADDR_W-1:0] {
    CTX_PARAM     = 3'd0,
    CTX_CARR      = 3'd1,
    CTX_RATES     = 3'd2,
    CTX_CODE      = 3'd3,
    CTX_CTRL      = 3'd4,
    CTX_RATE_A    = 3'd5,
    CTX_RATE_B    = 3'd6,
    CTX_MODE      = 3'd7
  } ctx_word_e;

  // Words 1 to 4 are state words, written by the engine while the slot is armed or running.
  function automatic logic ctx_is_state(input logic [CTX_ADDR_W-1:0] word);
    return (word >= CTX_CARR) && (word <= CTX_CTRL);
  endfunction

  // PARAMETER WORD
  typedef struct packed {
    logic [29:0]          reserved;
    logic [BLOCK_W-1:0]   start_block;
    logic [PROFILE_W-1:0] profile;
    logic                 mode_hw;      // mode channel owned by bit synchronization
    logic                 rate_hw;      // rate channel owned by the loops
    logic signed [FDMA_W-1:0] fdma;     // GLONASS channel number, -7 to 6
    logic [PRN_W-1:0]     prn;
    logic [ANT_W-1:0]     antenna;
    band_e                band;
  } ctx_param_t;

  // STATE WORDS
  typedef struct packed {
    logic [CYC_W-1:0]  cycles;
    logic [FRAC_W-1:0] frac;
  } ctx_carr_t;

  typedef struct packed {
    logic [FRAC_W-1:0] code_rate;   // chips per sample, unsigned fraction
    logic [FRAC_W-1:0] carr_rate;   // cycles per sample, signed fraction
  } ctx_rates_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [FRAC_W-1:0]  frac;
  } ctx_code_t;

  typedef struct packed {
    logic [BLOCK_W-1:0]   next_block;
    logic [CHIP_W-1:0]    chip;
    logic [MS_W-1:0]      ms_in_bit;    // ms-in-bit of the last epoch raised
    logic [LEN_W-1:0]     dump_cnt;     // epochs left in the integration
    logic [LEN_W-1:0]     part_cnt;     // epochs left to the partial, 0 = taken or none
    logic                 behind;       // epoch count is one below the last epoch raised
    logic                 rate_applied;
    logic                 mode_applied;
    logic                 started;      // integrating, after the first epoch
    logic                 first;        // next dump is the first after start
    logic                 invalid;      // samples skipped in this integration
    logic [LEN_W-1:0]     int_len;
    logic [SPACING_W-1:0] spacing;      // tap offset in eighths of a chip, 0 = 8/8
    logic [LEN_W-1:0]     partial;      // epoch of the partial inside the integration, 0 = none
    logic                 wipe;         // meander wipe
    logic [PROFILE_W-1:0] profile;
  } ctx_ctrl_t;

  // SHADOW WORDS
  typedef struct packed {
    logic [FRAC_W-1:0] code_rate;
    logic [FRAC_W-1:0] carr_rate;
  } ctx_rate_a_t;

  typedef struct packed {
    logic [EPOCH_W-1:0]       target;
    logic signed [STEP_W-1:0] code_step;  // 2^-15 chip units
    logic signed [STEP_W-1:0] carr_step;  // 2^-16 cycle units
  } ctx_rate_b_t;

  typedef struct packed {
    logic [EPOCH_W-1:0]   target;
    logic [8:0]           reserved;
    logic                 align;        // load ms_in_bit at the target epoch
    logic [MS_W-1:0]      ms_in_bit;
    logic [LEN_W-1:0]     int_len;
    logic [SPACING_W-1:0] spacing;
    logic [LEN_W-1:0]     partial;
    logic                 wipe;
    logic [PROFILE_W-1:0] profile;
  } ctx_mode_t;

  typedef struct packed {
    ctx_mode_t   mode;
    ctx_rate_b_t rate_b;
    ctx_rate_a_t rate_a;
    ctx_ctrl_t   ctrl;
    ctx_code_t   code;
    ctx_rates_t  rates;
    ctx_carr_t   carr;
    ctx_param_t  param;
  } ctx_t;

  typedef struct packed {
    ctx_ctrl_t   ctrl;
    ctx_code_t   code;
    ctx_rates_t  rates;
    ctx_carr_t   carr;
  } ctx_state_t;

  // SCHEDULER TO ENGINE
  typedef struct packed {
    logic                valid;        // one-cycle pulse on LOAD_CYCLE of the previous phase
    logic [SLOT_W-1:0]   slot;
    slot_state_e         state;
    logic                disable_req;  // stop at this block
    logic                fault_report; // slot faulted since its last load, write one status record
    logic                rate_req;     // request numbers from the round's copy
    logic                mode_req;
    logic [GEN_W-1:0]    generation;
    ctx_t                ctx;
  } ctx_load_t;

  // ENGINE TO SCHEDULER
  typedef struct packed {
    logic          started;       // armed slot reached its start block
    logic          stopped;       // slot returned to idle (disable, missed start)
    logic          start_missed;
    logic          resync_lost;   // too many blocks missed, slot faulted
    logic          skipped;       // blocks were skipped after an overrun
    logic          rate_applied;
    logic          mode_applied;
    logic          rate_late;
    logic          mode_late;
  } ctx_event_t;

  typedef struct packed {
    logic                valid;
    logic [SLOT_W-1:0]   slot;
    logic                write;    // state words are written back
    logic                pending;  // the next block raises the epoch that the code word holds
    ctx_state_t          state;
    ctx_event_t          events;
  } ctx_store_t;

  // HARDWARE COMMITS
  // Valid is held until ready. The scheduler answers each accepted commit with one response pulse.
  typedef struct packed {
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    logic [GEN_W-1:0]   generation;   // refused unless it is the slot's current generation
    ctx_rate_a_t        rate_a;
    ctx_rate_b_t        rate_b;
  } rate_commit_t;

  typedef struct packed {
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    logic [GEN_W-1:0]   generation;
    ctx_mode_t          mode;
  } mode_commit_t;

  typedef struct packed {
    logic               valid;        // one-cycle pulse
    logic               refused;
  } commit_rsp_t;

  // CLONE
  typedef struct packed {
    logic                   start;        // one-cycle pulse
    logic [SLOT_W-1:0]      source;
    logic [SLOT_W-1:0]      target;
    logic [ANT_W-1:0]       antenna;
    logic signed [31:0]     code_offset;  // 2^-16 chip
    logic signed [31:0]     carr_offset;  // 2^-32 cycle
    logic signed [31:0]     freq_offset;  // 2^-32 cycle per sample
    logic [LEN_W-1:0]       int_len;
    logic [PROFILE_W-1:0]   profile;
  } clone_req_t;

  typedef struct packed {
    logic busy;
    logic done;       // sticky until the next start
    logic aborted;
    logic rejected;
  } clone_status_t;

  // Pulsed when the target's words are written, before its first load and a code epoch before its first dump
  typedef struct packed {
    logic                   valid;
    logic [SLOT_W-1:0]      source;
    logic [SLOT_W-1:0]      target;
    logic [GEN_W-1:0]       generation;   // the target's new generation
    logic signed [31:0]     freq_offset;
  } clone_event_t;

endpackage
