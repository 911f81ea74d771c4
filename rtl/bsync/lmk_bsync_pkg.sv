// Types, constants and arithmetic helpers of bit synchronization.
package lmk_bsync_pkg;

  import lmk_pkg::*;

  // TIME MARK
  // First 30 bits of the 1 + x^3 + x^5 sequence, first bit sent on the left.
  localparam int unsigned MARK_LEN = 30;
  localparam logic [MARK_LEN-1:0] TIME_MARK = 30'b111110001101110101000010010110;
  localparam int unsigned MARK_CNT_W = 5;

  // HISTOGRAM
  localparam int unsigned NUM_BIN = MS_IN_BIT;
  localparam int unsigned HALF_BIT = MS_IN_BIT / 2;
  localparam int unsigned BIN_W = 16;
  localparam int unsigned HIST_WORDS = 5;
  localparam int unsigned BINS_PER_WORD = NUM_BIN / HIST_WORDS;
  localparam int unsigned HIST_WORD_W = BINS_PER_WORD * BIN_W;
  localparam int unsigned HIST_DEPTH = 256;
  localparam int unsigned HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam logic [BIN_W-1:0] BIN_MAX = '1;

  // SYMBOLS AND BATCHES
  localparam int unsigned SUM_W = 32;
  localparam int unsigned SOFT_W = 8;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned SOFT_EXP = 5;          // a sum with its leading one at the exponent reads 32 to 63
  localparam logic signed [31:0] SOFT_HIGH = 32'sd127;
  localparam logic signed [31:0] SOFT_LOW = -32'sd127;
  localparam int unsigned BATCH_MAX = 32;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned SYMS_PER_WORD = 8;
  localparam int unsigned BATCH_WORD_W = SYMS_PER_WORD * SOFT_W;
  localparam int unsigned BATCH_WORDS = BATCH_MAX / SYMS_PER_WORD;
  localparam int unsigned BATCH_RAMS = BATCH_WORDS - 1;  // the last word never leaves the state
  localparam int unsigned SAMPLE_TIME_W = 48;
  localparam int unsigned GPS_SYMBOL_MS = 20;
  localparam int unsigned GLO_SYMBOL_MS = 10;

  // QUEUES AND COMMITS
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned REC_QUEUE_DEPTH = 64;  // one record of every slot, with room to spare
  localparam int unsigned MIN_LEAD = 2;  // epochs between a dump and its commit target
  localparam int unsigned WRAP_STEP = 4;  // 2^32 is 16 mod 20, so a wrap moves the grid by 4
  localparam int unsigned GLO_PARTIAL = 10;
  localparam int unsigned REG_WORDS = 4;

  typedef enum logic [1:0] {
    STAGE_NONE    = 2'd0,
    STAGE_SEARCH  = 2'd1,
    STAGE_MEANDER = 2'd2,
    STAGE_SYNC    = 2'd3
  } stage_e;

  typedef enum logic [2:0] {
    COMMIT_NONE    = 3'd0,
    COMMIT_WANTED  = 3'd1,
    COMMIT_ISSUED  = 3'd2,
    COMMIT_DONE    = 3'd3,
    COMMIT_REFUSED = 3'd4
  } commit_state_e;

  // QUEUE ENTRY
  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic [GEN_W-1:0]         generation;
    band_e                    band;
    logic                     status;          // kind STATUS
    logic                     first;
    logic                     invalid;
    logic                     partial_valid;
    logic [LEN_W-1:0]         int_len;
    logic [EPOCH_W-1:0]       epoch;
    logic [MS_W-1:0]          residue;         // epoch mod 20
    logic [MS_W-1:0]          residue_wrap;    // (epoch + 2^32) mod 20
    logic [MS_W-1:0]          start_residue;   // (epoch - int_len) mod 20, the integration's start
    logic [MS_W-1:0]          start_wrap;      // (epoch - int_len + 2^32) mod 20
    logic [MS_W-1:0]          position;        // ms-in-bit of the epoch before
    logic [1:0]               lane;            // histogram lane and word of that position
    logic [2:0]               hist_word;
    logic [SAMPLE_TIME_W-1:0] sample_time;
    logic [MS_W-1:0]          ms_in_bit;
    logic [SPACING_W-1:0]     spacing;
    logic                     wipe;
    logic                     mode_hw;
    logic signed [SUM_W-1:0]  prompt;          // total P_I
    logic signed [SUM_W-1:0]  prompt_partial;  // partial P_I
  } entry_t;

  // PER-SLOT STATE
  typedef struct packed {
    // time-mark registers
    logic [EPOCH_W-1:0]       mark_epoch;
    logic [15:0]              mark_count;
    logic                     mark_inverted;
    logic [MARK_CNT_W-1:0]    mark_errors;
    // open batch
    logic [COUNT_W-1:0]       count;
    logic [BATCH_WORD_W-1:0]  word;              // symbols of the word being filled
    logic [EPOCH_W-1:0]       batch_epoch;
    logic [SAMPLE_TIME_W-1:0] batch_time;
    logic                     batch_mark;
    logic                     batch_inverted;
    logic [4:0]               batch_mark_index;
    // time-mark window
    logic [MARK_LEN-1:0]      window;
    logic [MARK_CNT_W-1:0]    fill;
    // soft-value scale
    logic [EXP_W-1:0]         scale;
    logic                     scale_set;
    // sums of the current bit
    logic                     good;
    logic signed [SUM_W-1:0]  sum_first;         // first half (GLONASS)
    logic signed [SUM_W-1:0]  sum_last;          // whole bit (GPS) or second half
    // previous used dump
    logic                     last_valid;
    logic [EPOCH_W-1:0]       last_epoch;
    logic [SAMPLE_TIME_W-1:0] last_time;
    logic                     last_wipe;
    logic                     last_piece;        // a 1 ms piece
    logic                     last_sign;
    // edge search
    logic [HIST_WORDS-1:0]    hist_mask;         // histogram words written since the restart
    logic [MS_W-1:0]          best_pos;
    logic [BIN_W-1:0]         best;
    logic [BIN_W-1:0]         second;
    logic [3:0]               meander;
    logic [MS_W-1:0]          edge_pos;
    logic [MS_W-1:0]          edge_residue;
    stage_e                   stage;
    band_e                    band;
    logic [GEN_W-1:0]         generation;
  } state_t;

  localparam int unsigned STATE_W = $bits(state_t);
  localparam int unsigned LANE_W = 64;
  localparam int unsigned LANES = (STATE_W + LANE_W - 1) / LANE_W;

  // A finished batch waiting in the record queue
  typedef struct packed {
    logic [7:0]                               symbol_ms;
    logic [BATCH_WORDS-1:0][BATCH_WORD_W-1:0] symbols;
    logic [SAMPLE_TIME_W-1:0]                 sample_time;
    logic [EPOCH_W-1:0]                       epoch;
    logic [COUNT_W-1:0]                       count;
    logic                                     mark;
    logic                                     inverted;
    logic [4:0]                               mark_index;
    band_e                                    band;
    logic [GEN_W-1:0]                         generation;
    logic [SLOT_W-1:0]                        slot;
  } record_t;

  // A dump or register read on its way through the pipeline
  localparam int unsigned PIPE_STEPS = 5;

  typedef struct packed {
    logic       valid;
    logic       is_reg;
    logic       reg_error;
    logic [1:0] reg_word;
    entry_t     entry;
  } token_t;

  // A good bit at its end, handed from the piece step to the symbol step
  typedef struct packed {
    logic                    done;       // a good bit ended
    logic                    broken;     // the stream broke on this dump
    logic signed [SUM_W-1:0] sum_first;  // GLONASS first half, meander removed
    logic signed [SUM_W-1:0] sum_last;   // GPS bit or GLONASS second half, meander removed
  } bit_t;

  // ARITHMETIC
  // Sums of base-16 digits keep the value modulo 5, so no divider is needed.
  function automatic logic [2:0] mod5_small(input logic [6:0] value);
    logic [4:0] folded;
    folded = 5'(value[6:4]) + 5'(value[3:0]);
    if (folded >= 5'd20) folded = folded - 5'd20;
    if (folded >= 5'd10) folded = folded - 5'd10;
    if (folded >= 5'd5) folded = folded - 5'd5;
    return folded[2:0];
  endfunction

  // The epoch modulo 20 is formed in two steps: the digit sum keeps the value modulo 5, and the
  // low two bits give it modulo 4.
  localparam int unsigned DIGIT_W = 7;

  function automatic logic [DIGIT_W-1:0] digit_sum(input logic [EPOCH_W-1:0] value);
    logic [DIGIT_W-1:0] digits;
    digits = '0;
    for (int i = 0; i < EPOCH_W / 4; i++) begin
      digits = digits + DIGIT_W'(value[4*i+:4]);
    end
    return digits;
  endfunction

  function automatic logic [MS_W-1:0] mod20_finish(input logic [DIGIT_W-1:0] digits,
                                                   input logic [1:0] low);
    logic [2:0] rem5;
    logic [6:0] combined;
    rem5 = mod5_small(digits);
    // Chinese remainder: r = 5 a + 16 b mod 20 for r mod 4 = a and r mod 5 = b
    combined = 7'(5 * low) + 7'({rem5, 4'b0});
    if (combined >= 7'd40) combined = combined - 7'd40;
    if (combined >= 7'd20) combined = combined - 7'd20;
    return combined[MS_W-1:0];
  endfunction

  // Bin p sits in word p mod 5, lane p div 5, so bins p and p + 10 share a word.
  function automatic logic [4:0] bin_place(input logic [MS_W-1:0] position);
    if (position >= MS_W'(15)) return {2'd3, 3'(position - MS_W'(15))};
    if (position >= MS_W'(10)) return {2'd2, 3'(position - MS_W'(10))};
    if (position >= MS_W'(5)) return {2'd1, 3'(position - MS_W'(5))};
    return {2'd0, 3'(position)};
  endfunction

  // (a - b) mod 20 for a and b in 0 to 19
  function automatic logic [MS_W-1:0] sub20(input logic [MS_W-1:0] a, input logic [MS_W-1:0] b);
    logic [MS_W:0] diff;
    diff = {1'b0, a} + 6'(NUM_BIN) - {1'b0, b};
    if (diff >= 6'(NUM_BIN)) diff = diff - 6'(NUM_BIN);
    return diff[MS_W-1:0];
  endfunction

  // (a + b) mod 20 for a and b in 0 to 19
  function automatic logic [MS_W-1:0] add20(input logic [MS_W-1:0] a, input logic [MS_W-1:0] b);
    logic [MS_W:0] total;
    total = {1'b0, a} + {1'b0, b};
    if (total >= 6'(NUM_BIN)) total = total - 6'(NUM_BIN);
    return total[MS_W-1:0];
  endfunction

  // CARRY-SELECT SUMS
  // The halves are added apart and the upper one is picked by the lower carry. Synthesis sizes
  // each carry network to its layout estimate, and a whole-word ripple that just fits there
  // misses the cycle in the netlist timing, so the sums of the pipeline are split by hand.
  localparam int unsigned SUM_HALF = SUM_W / 2;
  localparam int unsigned BIN_HALF = BIN_W / 2;

  function automatic logic [SUM_W-1:0] sum_select(input logic [SUM_W-1:0] a,
                                                  input logic [SUM_W-1:0] b, input logic carry);
    logic [  SUM_HALF:0] low;
    logic [SUM_HALF-1:0] high;
    logic [SUM_HALF-1:0] high_carry;
    low = {1'b0, a[SUM_HALF-1:0]} + {1'b0, b[SUM_HALF-1:0]} + (SUM_HALF + 1)'(carry);
    high = a[SUM_W-1:SUM_HALF] + b[SUM_W-1:SUM_HALF];
    high_carry = a[SUM_W-1:SUM_HALF] + b[SUM_W-1:SUM_HALF] + 1'b1;
    return {low[SUM_HALF] ? high_carry : high, low[SUM_HALF-1:0]};
  endfunction

  // The carry out stands above the sum
  function automatic logic [BIN_W:0] bin_select(input logic [BIN_W-1:0] a,
                                                input logic [BIN_W-1:0] b, input logic carry);
    logic [BIN_HALF:0] low;
    logic [BIN_HALF:0] high;
    logic [BIN_HALF:0] high_carry;
    low = {1'b0, a[BIN_HALF-1:0]} + {1'b0, b[BIN_HALF-1:0]} + (BIN_HALF + 1)'(carry);
    high = {1'b0, a[BIN_W-1:BIN_HALF]} + {1'b0, b[BIN_W-1:BIN_HALF]};
    high_carry = {1'b0, a[BIN_W-1:BIN_HALF]} + {1'b0, b[BIN_W-1:BIN_HALF]} + 1'b1;
    return {low[BIN_HALF] ? high_carry : high, low[BIN_HALF-1:0]};
  endfunction

  function automatic logic [SUM_W-1:0] magnitude(input logic signed [SUM_W-1:0] value);
    return value[SUM_W-1] ? SUM_W'(-value) : SUM_W'(value);
  endfunction

  function automatic logic [EXP_W-1:0] lead(input logic signed [SUM_W-1:0] value);
    logic [SUM_W-1:0] mag;
    logic [EXP_W-1:0] index;
    mag   = magnitude(value);
    index = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (mag[i]) index = EXP_W'(i);
    end
    return index;
  endfunction

  function automatic logic [SOFT_W-1:0] soft_value(input logic signed [SUM_W-1:0] value,
                                                   input logic [EXP_W-1:0] scale);
    logic [EXP_W-1:0] shift;
    logic signed [SUM_W-1:0] scaled;
    shift  = (scale > EXP_W'(SOFT_EXP)) ? scale - EXP_W'(SOFT_EXP) : '0;
    scaled = value >>> shift;
    if (scaled > SOFT_HIGH) return SOFT_HIGH[SOFT_W-1:0];
    if (scaled < SOFT_LOW) return SOFT_LOW[SOFT_W-1:0];
    return scaled[SOFT_W-1:0];
  endfunction

  function automatic logic [MARK_CNT_W-1:0] ones(input logic [MARK_LEN-1:0] bits);
    logic [MARK_CNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < MARK_LEN; i++) begin
      total = total + MARK_CNT_W'(bits[i]);
    end
    return total;
  endfunction

endpackage
