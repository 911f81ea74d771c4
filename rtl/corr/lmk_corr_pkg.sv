// Engine-internal types of the correlator.
package lmk_corr_pkg;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;

  // Cycle of the served phase on which the state words leave the engine.
  localparam int unsigned STORE_CYCLE = 48;

  // Cycle of the phase on which a staged dump moves to the output register.
  localparam int unsigned DUMP_CYCLE = STORE_CYCLE + 1;

  // Cycle on which the active context is replaced by the next one.
  localparam int unsigned SWAP_CYCLE = PHASE_CYCLES - 1;

  localparam int unsigned WPOS_W = 5;
  localparam int unsigned TAP_W = 4;
  localparam int unsigned CARR_INDEX_W = 5;
  localparam int unsigned TRIG_W = 4;
  localparam int unsigned ROT_W = 8;
  localparam int unsigned SKIP_W = 7;
  localparam int unsigned PHASE64_W = CYC_W + FRAC_W;
  localparam int unsigned SAMPLE_INDEX_W = 6;

  typedef enum logic [2:0] {
    OP_NONE    = 3'd0,
    OP_WAIT    = 3'd1,
    OP_PROCESS = 3'd2,
    OP_SKIP    = 3'd3,
    OP_STATUS  = 3'd4
  } corr_op_e;

  // Change of the epoch count over one sample
  typedef enum logic [1:0] {
    EPOCH_SAME = 2'd0,
    EPOCH_DEC  = 2'd1,
    EPOCH_INC  = 2'd2,
    EPOCH_INC2 = 2'd3
  } corr_epoch_step_e;

  // Working NCO and counter state of the served slot
  typedef struct packed {
    logic [PHASE64_W-1:0] carr_phase;
    logic [FRAC_W-1:0]    carr_rate;
    logic [EPOCH_W-1:0]   epoch;
    logic [CHIP_W-1:0]    chip;
    logic [FRAC_W-1:0]    code_frac;
    logic [FRAC_W-1:0]    code_rate;
    logic                 behind;         // epoch count one below the last epoch raised
    logic                 ahead;          // epoch count one above the last epoch raised
    logic [WPOS_W-1:0]    wpos;           // prompt chip inside the code window
    logic [MS_W-1:0]      ms_in_bit;
    logic [LEN_W-1:0]     dump_cnt;
    logic [LEN_W-1:0]     part_cnt;
    logic                 started;
    logic                 first;
    logic                 invalid;
    logic                 partial_valid;
    logic [LEN_W-1:0]     int_len;
    logic [SPACING_W-1:0] spacing;
    logic [LEN_W-1:0]     partial;
    logic                 wipe;
    logic [PROFILE_W-1:0] profile;
    logic                 rate_applied;
    logic                 mode_applied;
    logic                 rate_pend;
    logic                 mode_pend;
  } corr_nco_t;

  // Shadow channels of the served slot, fixed for the block
  typedef struct packed {
    logic        rate_req;
    logic        mode_req;
    ctx_rate_a_t rate_a;
    ctx_rate_b_t rate_b;
    ctx_mode_t   mode;
  } corr_shadow_t;

  // What one sample does, for the sample path and the dump
  typedef struct packed {
    logic                    epoch;         // epoch sample
    logic                    dump;          // totals so far leave in a dump
    logic                    short_int;
    logic                    restart;       // totals clear before this sample
    logic                    take_partial;  // partial takes the totals so far
    logic                    integrate;
    logic                    negate;
    logic [CARR_INDEX_W-1:0] carr_index;
    logic [TAP_W-1:0]        tap_e;
    logic [TAP_W-1:0]        tap_p;
    logic [TAP_W-1:0]        tap_l;
    logic                    rate_hit;
    logic                    mode_hit;
    logic [EPOCH_W-1:0]      epoch_raised;
    dump_flags_t             flags;
    logic [LEN_W-1:0]        int_len;       // fields of the integration that ended
    logic [PROFILE_W-1:0]    profile;
  } corr_lane_t;

  // Rotated sample and tap signs, one lane
  typedef struct packed {
    logic signed [ROT_W-1:0] i;
    logic signed [ROT_W-1:0] q;
    logic                    neg_e;
    logic                    neg_p;
    logic                    neg_l;
  } corr_rot_t;

  // Accumulator events of one cycle, at most one epoch per pair
  typedef struct packed {
    logic       valid;
    logic       lane;          // lane of the epoch sample
    logic       dump;
    logic       restart;
    logic       take_partial;
    logic [1:0] integrate;     // per lane
  } corr_acc_ev_t;

  function automatic logic [EPOCH_W-1:0] epoch_stepped(input logic [EPOCH_W-1:0] epoch,
                                                       input corr_epoch_step_e step);
    unique case (step)
      EPOCH_DEC: return epoch - 1'b1;
      EPOCH_INC: return epoch + 1'b1;
      EPOCH_INC2: return epoch + EPOCH_W'(2);
      default: return epoch;
    endcase
  endfunction

  // Epoch step as a count from one below
  function automatic logic [2:0] epoch_step_rank(input corr_epoch_step_e step);
    unique case (step)
      EPOCH_DEC: return 3'd0;
      EPOCH_INC: return 3'd2;
      EPOCH_INC2: return 3'd3;
      default: return 3'd1;
    endcase
  endfunction

  function automatic logic [CHIP_W-1:0] code_len(input band_e band);
    return (band == BAND_GLO) ? CHIP_W'(GLO_CODE_LEN) : CHIP_W'(GPS_CODE_LEN);
  endfunction

endpackage
