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

  // Code fraction sums of one lane, each with its carry into the chip
  localparam int unsigned CODE_SUM_W = FRAC_W + 4;

  typedef struct packed {
    logic [FRAC_W:0]   step_sum;       // fraction plus the code step
    logic [FRAC_W+1:0] hit_sum;        // fraction plus the code step and the new code rate
    logic [FRAC_W:0]   miss_sum;       // fraction plus the code rate
    logic [FRAC_W:0]   miss_sum_hit0;  // lane 1 only, after an update on lane 0
  } corr_code_t;

  // Constants of a block that bring the fraction at a pair's start to the code sums of the pair
  typedef struct packed {
    logic [CODE_SUM_W-1:0] start;   // to the fraction at the pair's start
    logic [CODE_SUM_W-1:0] r;       // plus the code rate
    logic [CODE_SUM_W-1:0] r2;      // plus twice the code rate
    logic [CODE_SUM_W-1:0] s;       // plus the code step
    logic [CODE_SUM_W-1:0] s_rn;    // plus the step and the new rate
    logic [CODE_SUM_W-1:0] s_2rn;   // plus the step and twice the new rate
    logic [CODE_SUM_W-1:0] r_s;     // plus the rate and the step
    logic [CODE_SUM_W-1:0] r_s_rn;  // plus the rate, the step and the new rate
  } corr_const_t;

  // Carrier sums of one lane, relative to the pair's start
  typedef struct packed {
    logic [PHASE64_W-1:0] carr_hit_mid;   // phase plus the carrier step
    logic [PHASE64_W-1:0] carr_hit_adv;   // phase plus the carrier step and the new rate
    logic [PHASE64_W-1:0] carr_miss_adv;  // phase plus the carrier rate
  } corr_carr_t;

  // Code and carrier sums of one lane
  typedef struct packed {
    logic [FRAC_W:0]      step_sum;
    logic [FRAC_W+1:0]    hit_sum;
    logic [FRAC_W:0]      miss_sum;
    corr_carr_t           carr;
  } corr_sums_t;

  // Epoch counts one below, one above and two above a lane's input state
  typedef struct packed {
    logic [EPOCH_W-1:0] dec;
    logic [EPOCH_W-1:0] inc;
    logic [EPOCH_W-1:0] inc2;
  } corr_near_t;

  // Chip of a lane's input state and its neighbours, taken modulo the code length
  typedef struct packed {
    logic              zero;
    logic              last;       // code length less one
    logic              last2;      // code length less two
    logic [CHIP_W-1:0] dec;        // one below
    logic [CHIP_W-1:0] dec_next;   // one below, plus one without wrap
    logic [CHIP_W-1:0] inc;        // one above
    logic [CHIP_W-1:0] inc_next;   // one above, plus one without wrap
    logic [CHIP_W-1:0] next;       // plus one without wrap
  } corr_chip_t;

  // Change of the chip over one sample, -1 to 2
  typedef enum logic [1:0] {
    CHIP_SAME = 2'd0,
    CHIP_DEC  = 2'd1,
    CHIP_INC  = 2'd2,
    CHIP_INC2 = 2'd3
  } corr_chip_step_e;

  function automatic corr_chip_t chip_info(input logic [CHIP_W-1:0] chip,
                                           input logic [CHIP_W-1:0] len);
    corr_chip_t info;
    info.zero = chip == '0;
    info.last = chip == len - 1'b1;
    info.last2 = chip == len - CHIP_W'(2);
    info.dec = info.zero ? len - 1'b1 : chip - 1'b1;
    info.dec_next = info.zero ? len : chip;
    info.inc = info.last ? '0 : chip + 1'b1;
    info.inc_next = info.last ? CHIP_W'(1) : chip + CHIP_W'(2);
    info.next = chip + 1'b1;
    return info;
  endfunction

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
    logic [MS_W-1:0]         ms_in_bit;     // after the epoch test, before an aligning update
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

  // A 32-bit count plus a small signed value, with the carry taken across bytes by select, so
  // that no carry ripples through all 32 bits
  function automatic logic [31:0] add_small(input logic [31:0] value,
                                            input logic signed [3:0] delta);
    logic [ 8:0] low;
    logic [31:8] up;
    logic [31:8] down;
    logic        run_up;
    logic        run_down;
    low = {1'b0, value[7:0]} + 9'(delta);
    run_up = !delta[3] && low[8];
    run_down = delta[3] && low[8];
    for (int b = 1; b < 4; b++) begin
      up[8*b+:8] = run_up ? value[8*b+:8] + 1'b1 : value[8*b+:8];
      down[8*b+:8] = run_down ? value[8*b+:8] - 1'b1 : value[8*b+:8];
      run_up = run_up && (value[8*b+:8] == '1);
      run_down = run_down && (value[8*b+:8] == '0);
    end
    return delta[3] ? {down, low[7:0]} : {up, low[7:0]};
  endfunction

  // Adders with carry select over bytes, so that no carry ripples through the whole width. Narrower
  // operands are zero-extended, and the unused bytes fall away in synthesis.
  localparam int unsigned SUM_W = 64;

  function automatic logic [SUM_W:0] add_select(input logic [SUM_W-1:0] a,
                                                input logic [SUM_W-1:0] b, input logic carry_in);
    logic [SUM_W-1:0] sum;
    logic [8:0] with_carry;
    logic [8:0] without_carry;
    logic carry;
    carry = carry_in;
    for (int p = 0; p < SUM_W / 8; p++) begin
      without_carry = 9'(a[8*p+:8]) + 9'(b[8*p+:8]);
      with_carry = 9'(a[8*p+:8]) + 9'(b[8*p+:8]) + 1'b1;
      sum[8*p+:8] = carry ? with_carry[7:0] : without_carry[7:0];
      carry = carry ? with_carry[8] : without_carry[8];
    end
    return {carry, sum};
  endfunction

  // Three operands through one carry-save step
  function automatic logic [SUM_W-1:0] add3_select(input logic [SUM_W-1:0] a,
                                                   input logic [SUM_W-1:0] b,
                                                   input logic [SUM_W-1:0] c);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_W:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = add_select(a ^ b ^ c, ((a & b) | (a & c) | (b & c)) << 1, 1'b0);
    return total[SUM_W-1:0];
  endfunction

  function automatic logic [SUM_W-1:0] add4_select(input logic [SUM_W-1:0] a,
                                                   input logic [SUM_W-1:0] b,
                                                   input logic [SUM_W-1:0] c,
                                                   input logic [SUM_W-1:0] d);
    logic [SUM_W-1:0] half;
    logic [SUM_W-1:0] carry;
    half  = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return add3_select(half, carry, d);
  endfunction

  function automatic logic [CODE_SUM_W-1:0] code_add(input logic [CODE_SUM_W-1:0] a,
                                                     input logic [CODE_SUM_W-1:0] b);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_W:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = add_select(SUM_W'(a), SUM_W'(b), 1'b0);
    return total[CODE_SUM_W-1:0];
  endfunction

  function automatic logic [CHIP_W-1:0] code_len(input band_e band);
    return (band == BAND_GLO) ? CHIP_W'(GLO_CODE_LEN) : CHIP_W'(GPS_CODE_LEN);
  endfunction

  // Whether an update target lies above the epoch count plus an index of 0 to 2. Index 3 cannot
  // occur, and reads as above so that nothing is dropped.
  function automatic logic gap_above(input logic [2:0] gaps, input logic [1:0] index);
    unique case (index)
      2'd0: return gaps[0];
      2'd1: return gaps[1];
      2'd2: return gaps[2];
      default: return 1'b1;
    endcase
  endfunction

endpackage
