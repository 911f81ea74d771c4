// Types, widths and constant tables of the tracking loops.
package lmk_loop_pkg;

  import lmk_pkg::*;

  // QUEUE
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned QUEUE_ADDR_W = 8;

  // Cycles per dump allowed by the budget
  localparam int unsigned LOOP_BUDGET = 400;

  // Cycle counter of the dump schedule
  localparam int unsigned JOB_CYCLE_W = 7;

  // WIDTHS
  localparam int unsigned COMB_W = 28;  // combined correlator value
  localparam int unsigned MAG_W = COMB_W;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned NORM_W = 16;  // normalized component
  localparam int unsigned CORDIC_ITER = 16;
  localparam int unsigned CORDIC_XY_W = 20;
  localparam int unsigned CORDIC_Z_W = 22;
  localparam int unsigned CORDIC_LAT = CORDIC_ITER + 1;
  localparam int unsigned MUL_W = 34;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned MUL_LAT = 4;
  localparam int unsigned INTEG_W = 50;  // F and A integrators
  localparam int unsigned ANGLE_W = 20;  // two-quadrant angle, 2^-20 cycle
  localparam int unsigned AMB_W = 6;
  localparam int unsigned PLL_DISC_W = 26;
  localparam int unsigned FLL_DISC_W = 22;
  localparam int unsigned DLL_DISC_W = 17;
  localparam int unsigned POWER_W = 57;
  localparam int unsigned LOG_W = 16;
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned CN0_W = 16;
  localparam int unsigned REFUSED_W = 8;
  localparam int unsigned STORED_W = COMB_W;  // queued correlator value
  localparam int unsigned EPOCH_LOW_W = 5;  // epoch bits kept for the actual length
  localparam int unsigned AVG_COUNT_W = 5;  // pairs since the restart, up to 31
  localparam int unsigned AVG_SHIFT = 5;  // steady averaging weight 1/32
  localparam int unsigned PULL_COUNT = 4;  // weight count the FLL hand-off waits for
  localparam int unsigned MAG_P_W = 16;  // prompt magnitude mP
  localparam int unsigned PHASE_AVG_W = 19;  // phase-lock value, 2^-20 cycle
  localparam int unsigned POWER_AVG_W = 13;  // power-lock value, 2^-8 dB
  localparam int unsigned CODE_FRAC_W = 16;  // code rate bits below 2^-32
  localparam int unsigned CODE_REM_W = 33;  // code phase remainder, 2^-48 chip
  localparam int unsigned CODE_INT_W = 32;  // DLL integrator, 2^-48 chip per sample
  localparam int unsigned SAMPLES_W = 20;  // band samples in an integration
  localparam int unsigned CLONE_DEPTH = 2;

  localparam int unsigned QUARTER = 1 << 18;  // a quarter cycle in 2^-20 units
  localparam int unsigned EIGHTH = 1 << 17;
  localparam int unsigned HALF = 1 << 19;
  localparam int unsigned ROT_INPUT = 19898;  // 2^15 over the CORDIC gain
  localparam int unsigned DB_PER_LOG2 = 3083;  // 10 log10(2) in 2^-10

  typedef enum logic [1:0] {
    STAGE_EMPTY  = 2'd0,
    STAGE_CLONED = 2'd1,
    STAGE_PRIME  = 2'd2,
    STAGE_TRACK  = 2'd3
  } loop_stage_e;

  // QUEUE ENTRY
  // Totals and partials keep their low 28 bits, so the short flag fits the 512-bit row.
  typedef struct packed {
    logic signed [STORED_W-1:0] e_i;
    logic signed [STORED_W-1:0] e_q;
    logic signed [STORED_W-1:0] p_i;
    logic signed [STORED_W-1:0] p_q;
    logic signed [STORED_W-1:0] l_i;
    logic signed [STORED_W-1:0] l_q;
  } loop_epl_t;

  // The flags of a dump in one field, because a short or invalid flag means nothing on a status
  // dump and a short flag nothing on an invalid one, and the saved bit keeps the row at 512.
  typedef enum logic [1:0] {
    ENTRY_DUMP    = 2'd0,
    ENTRY_SHORT   = 2'd1,  // closed early by a mode update
    ENTRY_INVALID = 2'd2,
    ENTRY_STATUS  = 2'd3   // kind STATUS
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e              kind;
    logic [SLOT_W-1:0]        slot;
    logic [GEN_W-1:0]         generation;
    band_e                    band;
    logic [EPOCH_W-1:0]       epoch;
    logic [LEN_W-1:0]         int_len;        // integration that ended
    logic [PROFILE_W-1:0]     profile;
    logic                     partial_valid;
    logic [FRAC_W-1:0]        carr_rate;
    logic [FRAC_W-1:0]        code_rate;
    logic                     rate_hw;
    logic signed [FDMA_W-1:0] fdma;
    logic [LEN_W-1:0]         next_len;       // integration that starts on the epoch
    logic [AID_TAG_W-1:0]     sample_time;    // input sample of the epoch, bits 47:0
    loop_epl_t                total;
    loop_epl_t                partial;
  } loop_entry_t;

  // PER-SLOT STATE
  typedef struct packed {
    loop_stage_e                  stage;
    logic [GEN_W-1:0]             generation;
    band_e                        band;
    logic signed [INTEG_W-1:0]    freq;         // F, 2^-48 cycle per 100 ns
    logic signed [INTEG_W-1:0]    accel;        // A, per ms
    logic [FRAC_W-1:0]            code_ref;     // C0
    logic signed [FRAC_W-1:0]     carr_ref;     // R0
    logic signed [NORM_W-1:0]     prev_i;
    logic signed [NORM_W-1:0]     prev_q;
    logic signed [ANGLE_W-1:0]    prev_angle;
    logic signed [AMB_W-1:0]      amb;
    logic signed [STEP_W-1:0]     step_last;    // S1
    logic signed [STEP_W-1:0]     step_before;  // S2
    logic [POWER_W-1:0]           power_diff;   // PD
    logic [POWER_W-1:0]           power_corr;   // PC, signed
    logic [POWER_W-1:0]           amp_prod;     // AP
    logic [POWER_W-1:0]           amp_var;      // AV
    logic                         high_snr;     // HS, PC > 2 PD
    logic [MAG_P_W-1:0]           mag_last;     // PM
    logic [PHASE_AVG_W-1:0]       phase_avg;    // PH
    logic signed [POWER_AVG_W-1:0] power_avg;   // G
    logic                         pulled;       // H, the carrier was handed to the PLL
    logic [SHIFT_W-1:0]           shift_last;   // PS
    logic [LEN_W-1:0]             len_last;     // NL
    logic [AVG_COUNT_W-1:0]       avg_count;    // V, pairs since the restart
    logic [EPOCH_LOW_W-1:0]       epoch_low;    // EL
    logic [CODE_REM_W-1:0]        code_rem;     // RC
    logic signed [CODE_INT_W-1:0] code_int;     // W
    logic                         phase_lock;
    logic                         power_lock;
    logic                         lost;
    logic [TIMER_W-1:0]           timer;
    logic [CN0_W-1:0]             cn0;
    logic signed [PLL_DISC_W-1:0] pll_disc;
    logic signed [FLL_DISC_W-1:0] fll_disc;
    logic signed [DLL_DISC_W-1:0] dll_disc;
    logic signed [FRAC_W-1:0]     aid_last;     // LA
    logic                         aid_applied;  // AF
    logic                         aid_stale;    // ST
  } loop_state_t;

  // AIDING RECORD IN THE RECORD RAM
  // RG and RW are kept in flops beside it, so the window reads VALID without the RAM port.
  typedef struct packed {
    logic signed [FRAC_W-1:0]  freq;  // RF
    logic signed [FRAC_W-1:0]  rate;  // RR
    logic [AID_TAG_W-1:0]      tag;   // RT
  } aid_record_t;

  localparam int unsigned AID_TERM_W = 40;  // (RR q) >>> 18
  localparam int unsigned AID_AGE_W = 27;  // q, the age in 2^-10 ms
  localparam int unsigned AID_SCALE = 26844;  // 2^30 / 40,000 rounded
  localparam int unsigned SAMPLES_PER_MS_IN = 40000;  // input samples

  function automatic logic at_cycle(input logic [JOB_CYCLE_W-1:0] cycle, input int unsigned value);
    return 32'(cycle) == value;
  endfunction

  function automatic logic signed [INTEG_W-1:0] saturate_integ(
      input logic signed [INTEG_W+1:0] value);
    logic signed [INTEG_W+1:0] top;
    logic signed [INTEG_W+1:0] bottom;
    top = (INTEG_W + 2)'({1'b0, {(INTEG_W - 1) {1'b1}}});
    bottom = -top - 1;
    if (value > top) begin
      return INTEG_W'(top);
    end else if (value < bottom) begin
      return INTEG_W'(bottom);
    end
    return INTEG_W'(value);
  endfunction

  // CORDIC ANGLE TABLE, round(2^20 atan(2^-i) / 2 pi)
  function automatic logic [CORDIC_Z_W-1:0] cordic_atan(input int unsigned i);
    case (i)
      0: return 22'd131072;
      1: return 22'd77376;
      2: return 22'd40884;
      3: return 22'd20753;
      4: return 22'd10417;
      5: return 22'd5213;
      6: return 22'd2607;
      7: return 22'd1304;
      8: return 22'd652;
      9: return 22'd326;
      10: return 22'd163;
      11: return 22'd81;
      12: return 22'd41;
      13: return 22'd20;
      14: return 22'd10;
      default: return 22'd5;
    endcase
  endfunction

  // CODE-TO-CARRIER RATIO x 2^40
  function automatic logic [29:0] aid_ratio(input band_e band,
                                            input logic signed [FDMA_W-1:0] fdma);
    if (band == BAND_GPS) begin
      return 30'd713968589;
    end
    case (fdma)
      -4'sd7:  return 30'd351582270;
      -4'sd6:  return 30'd351458561;
      -4'sd5:  return 30'd351334938;
      -4'sd4:  return 30'd351211403;
      -4'sd3:  return 30'd351087954;
      -4'sd2:  return 30'd350964592;
      -4'sd1:  return 30'd350841317;
      4'sd0:   return 30'd350718128;
      4'sd1:   return 30'd350595026;
      4'sd2:   return 30'd350472010;
      4'sd3:   return 30'd350349081;
      4'sd4:   return 30'd350226238;
      4'sd5:   return 30'd350103480;
      4'sd6:   return 30'd349980809;
      4'sd7:   return 30'd349858224;  // outside the band plan
      default: return 30'd351706067;  // k = -8, outside the band plan
    endcase
  endfunction

  function automatic epl_t widen(input loop_epl_t value);
    epl_t result;
    result.e_i = ACC_W'(value.e_i);
    result.e_q = ACC_W'(value.e_q);
    result.p_i = ACC_W'(value.p_i);
    result.p_q = ACC_W'(value.p_q);
    result.l_i = ACC_W'(value.l_i);
    result.l_q = ACC_W'(value.l_q);
    return result;
  endfunction

  function automatic loop_epl_t narrow(input epl_t value);
    loop_epl_t result;
    result.e_i = STORED_W'(value.e_i);
    result.e_q = STORED_W'(value.e_q);
    result.p_i = STORED_W'(value.p_i);
    result.p_q = STORED_W'(value.p_q);
    result.l_i = STORED_W'(value.l_i);
    result.l_q = STORED_W'(value.l_q);
    return result;
  endfunction

  // LOCK DETECTOR WEIGHTS AND THRESHOLD BY LENGTH
  function automatic logic [2:0] phase_weight(input logic [LEN_W-1:0] len);
    if (len <= LEN_W'(1)) return 3'd4;
    if (len <= LEN_W'(3)) return 3'd3;
    if (len <= LEN_W'(7)) return 3'd2;
    return 3'd0;
  endfunction

  function automatic logic [2:0] power_weight(input logic [LEN_W-1:0] len);
    if (len <= LEN_W'(1)) return 3'd4;
    if (len <= LEN_W'(3)) return 3'd3;
    if (len <= LEN_W'(7)) return 3'd2;
    return 3'd1;
  endfunction

  function automatic logic [PHASE_AVG_W-1:0] phase_threshold(input logic [LEN_W-1:0] len);
    return (len <= LEN_W'(3)) ? PHASE_AVG_W'(98304) : PHASE_AVG_W'(65536);
  endfunction

  // round(256 log2(1000 / len))
  function automatic logic [LOG_W-1:0] log_len(input logic [LEN_W-1:0] len);
    case (len)
      5'd1: return 16'd2551;
      5'd2: return 16'd2295;
      5'd3: return 16'd2145;
      5'd4: return 16'd2039;
      5'd5: return 16'd1957;
      5'd6: return 16'd1889;
      5'd7: return 16'd1833;
      5'd8: return 16'd1783;
      5'd9: return 16'd1740;
      5'd10: return 16'd1701;
      5'd11: return 16'd1666;
      5'd12: return 16'd1633;
      5'd13: return 16'd1604;
      5'd14: return 16'd1577;
      5'd15: return 16'd1551;
      5'd16: return 16'd1527;
      5'd17: return 16'd1505;
      5'd18: return 16'd1484;
      5'd19: return 16'd1464;
      5'd20: return 16'd1445;
      default: return 16'd2551;
    endcase
  endfunction

endpackage
