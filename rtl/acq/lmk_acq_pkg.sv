// Constants, tables and types of the search array.
package lmk_acq_pkg;

  import lmk_pkg::*;

  localparam int unsigned LAGS = 128;
  localparam int unsigned LAG_W = $clog2(LAGS);
  localparam int unsigned GROUP_W = 9;  // lag_first + g, up to 510
  localparam int unsigned BIN_W = 16;
  localparam int unsigned ROT_W = 6;  // rotated sample, at most 24
  localparam int unsigned CORR_W = 20;  // coherent sum, at most 20,460 x 24
  localparam int unsigned SQUARE_W = 2 * CORR_W;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned POWER_SHIFT = 8;
  localparam int unsigned NOISE_SHIFT = 4;
  localparam int unsigned MS_LEN_W = CHIP_W + 1;  // 2N samples a millisecond
  localparam int unsigned SAMPLE_INDEX_W = 16;
  localparam int unsigned CM_W = 12;  // coherent x noncoherent
  localparam int unsigned CMN_W = 22;  // chips of a pass
  localparam int unsigned WINDOW_COUNT_W = CMN_W - 4;
  localparam int unsigned QUEUE_DEPTH = 4;  // stream windows
  localparam int unsigned TRIG_INDEX_W = 5;
  localparam int unsigned COHERENT_MAX = 10;

  // Tags that travel with a sample through the array
  typedef struct packed {
    logic                    period_end;    // last sample of a coherent period
    logic                    pass_end;      // last sample of a pass
    logic                    final_sample;  // last sample of the search
    logic                    first_period;  // period 0 of its pass
    logic                    last_period;   // period M - 1 of its pass
    logic [GROUP_W-1:0]      group;
    logic signed [BIN_W-1:0] bin;
  } acq_tag_t;

  typedef struct packed {
    logic [POWER_W-1:0]      power;
    logic [15:0]             lag;
    logic signed [BIN_W-1:0] bin;
  } acq_entry_t;

  function automatic logic [CHIP_W-1:0] code_length(input band_e band);
    return band == BAND_GLO ? CHIP_W'(GLO_CODE_LEN) : CHIP_W'(GPS_CODE_LEN);
  endfunction

  // (value + step) mod length, for value below length and step below length
  function automatic logic [CHIP_W-1:0] chip_add(input logic [CHIP_W-1:0] value,
                                                 input logic [CHIP_W-1:0] step,
                                                 input logic [CHIP_W-1:0] length);
    logic [CHIP_W:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum >= {1'b0, length} ? CHIP_W'(sum - {1'b0, length}) : CHIP_W'(sum);
  endfunction

  // 32-bit add with carry in and out, as two 16-bit halves with the upper half formed for both
  // carries. Synthesis otherwise tends to leave a 32-bit ripple chain on the paths below.
  function automatic logic [32:0] add_select(input logic [31:0] a, input logic [31:0] b,
                                             input logic carry);
    logic [16:0] low;
    logic [16:0] high0;
    logic [16:0] high1;
    low   = {1'b0, a[15:0]} + {1'b0, b[15:0]} + 17'(carry);
    high0 = {1'b0, a[31:16]} + {1'b0, b[31:16]};
    high1 = {1'b0, a[31:16]} + {1'b0, b[31:16]} + 17'd1;
    return low[16] ? {high1, low[15:0]} : {high0, low[15:0]};
  endfunction

  // Sum of the two squares, 41 bits, as three carry-select pieces of 14, 14 and 12 bits
  function automatic logic [40:0] add_energy(input logic [39:0] a, input logic [39:0] b);
    logic [14:0] low;
    logic [14:0] mid0;
    logic [14:0] mid1;
    logic [12:0] high0;
    logic [12:0] high1;
    logic [14:0] mid;
    logic [12:0] high;
    low   = {1'b0, a[13:0]} + {1'b0, b[13:0]};
    mid0  = {1'b0, a[27:14]} + {1'b0, b[27:14]};
    mid1  = {1'b0, a[27:14]} + {1'b0, b[27:14]} + 15'd1;
    mid   = low[14] ? mid1 : mid0;
    high0 = {1'b0, a[39:28]} + {1'b0, b[39:28]};
    high1 = {1'b0, a[39:28]} + {1'b0, b[39:28]} + 13'd1;
    high  = mid[14] ? high1 : high0;
    return {high[12:0], mid[13:0], low[13:0]};
  endfunction

endpackage
