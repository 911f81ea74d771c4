// Constants and tables of the snapshot capture.
package lmk_snap_pkg;

  import lmk_pkg::*;

  localparam int unsigned BLOCK_ABS_W = TIME_W - 16;  // absolute block count
  localparam int unsigned BAND_SAMPLE_W = BLOCK_ABS_W + 6;  // absolute band sample count
  localparam int unsigned MIX_W = 8;  // mixed sample, at most 64
  localparam int unsigned SUM_W = 12;  // resampler sum, at most 1,280
  localparam int unsigned LEVEL_W = 18;  // requantizer level
  localparam int unsigned COUNT_W = 17;  // captured samples, up to 65,536
  localparam int unsigned PRESET_W = 26;  // bits of 64 B0 inc that survive mod 2^32
  localparam int unsigned TRIG_INDEX_W = 5;

  // round(2^32 x 562.5 kHz / 20 MHz)
  localparam logic [31:0] FDMA_STEP = 32'd120_795_955;

  // Resampler words, round(2^32 x output rate / band rate)
  localparam logic [31:0] INC_GPS_FULL = 32'd878_750_309;
  localparam logic [31:0] INC_GPS_HALF = 32'd438_945_658;
  localparam logic [31:0] INC_GLO_FULL = 32'd439_375_154;
  localparam logic [31:0] INC_GLO_HALF = 32'd219_472_829;

  function automatic logic [31:0] resampler_inc(input band_e band, input logic half);
    unique case ({
      band == BAND_GLO, half
    })
      2'b00:   return INC_GPS_FULL;
      2'b01:   return INC_GPS_HALF;
      2'b10:   return INC_GLO_FULL;
      default: return INC_GLO_HALF;
    endcase
  endfunction

  // 32-bit add as two 16-bit halves with the upper half formed for both carries. Synthesis
  // otherwise tends to leave a 32-bit ripple chain on the phase paths.
  function automatic logic [31:0] add_split(input logic [31:0] a, input logic [31:0] b);
    logic [16:0] low;
    logic [15:0] high0;
    logic [15:0] high1;
    low   = {1'b0, a[15:0]} + {1'b0, b[15:0]};
    high0 = a[31:16] + b[31:16];
    high1 = a[31:16] + b[31:16] + 16'd1;
    return {low[16] ? high1 : high0, low[15:0]};
  endfunction

  // fdma x FDMA_STEP mod 2^32, from the four bits of the signed channel
  function automatic logic [31:0] mixer_step(input logic signed [FDMA_W-1:0] fdma);
    logic [31:0] step;
    step = '0;
    for (int b = 0; b < FDMA_W - 1; b++) begin
      if (fdma[b]) begin
        step = step + (FDMA_STEP << b);
      end
    end
    if (fdma[FDMA_W-1]) begin
      step = step - (FDMA_STEP << (FDMA_W - 1));
    end
    return step;
  endfunction

endpackage
