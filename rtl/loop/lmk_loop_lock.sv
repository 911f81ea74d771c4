// Pair averages, C/N0 in the log domain, lock detectors and the loss timer.
module lmk_loop_lock
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 active_i,          // a dump is in progress
    input  logic               [JOB_CYCLE_W-1:0] cycle_i,
    input  logic signed        [     PROD_W-1:0] product_i,
    input  logic signed        [      MUL_W-1:0] dot_i,             // FLL dot product from cycle 13
    input  logic signed        [     NORM_W-1:0] prompt_i_i,        // PN
    input  logic signed        [     NORM_W-1:0] prompt_q_i,
    input  logic signed        [     NORM_W-1:0] prev_i_i,          // PP of the slot's state
    input  logic signed        [     NORM_W-1:0] prev_q_i,
    input  logic               [    SHIFT_W-1:0] prompt_shift_i,
    input  logic               [    SHIFT_W-1:0] shift_last_i,      // PS of the slot's state
    input  logic signed        [    ANGLE_W-1:0] angle_i,           // ep from cycle 23
    input  logic               [    MAG_P_W-1:0] mag_i,             // mP from cycle 23
    input  logic               [    MAG_P_W-1:0] mag_last_i,        // PM of the slot's state
    input  logic                                 init_i,            // the dump initializes the slot
    input  logic                                 seed_i,            // the slot is not in TRACK
    input  logic               [      LEN_W-1:0] int_len_i,         // actual length of the integration
    input  logic               [      LEN_W-1:0] len_last_i,        // NL of the slot's state
    input  logic               [    POWER_W-1:0] power_diff_i,      // PD
    input  logic               [    POWER_W-1:0] power_corr_i,      // PC, signed
    input  logic               [    POWER_W-1:0] amp_prod_i,        // AP
    input  logic               [    POWER_W-1:0] amp_var_i,         // AV
    input  logic                                 high_snr_i,        // HS
    input  logic               [AVG_COUNT_W-1:0] avg_count_i,
    input  logic               [PHASE_AVG_W-1:0] phase_avg_i,       // PH
    input  logic signed        [POWER_AVG_W-1:0] power_avg_i,       // G
    input  logic               [      CN0_W-1:0] cn0_i,
    input  logic               [    TIMER_W-1:0] timer_i,
    input  logic                                 lost_i,
    input  logic                                 pulled_i,          // H of the slot's state
    input  logic                                 locked_i,          // both lock flags of the state
    input  logic               [           15:0] lock_threshold_i,
    input  logic               [           15:0] loss_time_i,
    output logic signed        [        LOG_W:0] log_ratio_o,       // multiplier operand on cycle 45
    output logic signed        [        LOG_W:0] power_ratio_o,     // multiplier operand on cycle 46
    output logic signed        [      MUL_W-1:0] change_i_o,        // multiplier operand on cycle 14
    output logic signed        [      MUL_W-1:0] change_q_o,        // multiplier operand on cycle 15
    output logic signed        [      MUL_W-1:0] mag_change_o,      // multiplier operand on cycle 28
    output logic               [    POWER_W-1:0] power_diff_o,
    output logic               [    POWER_W-1:0] power_corr_o,
    output logic               [    POWER_W-1:0] amp_prod_o,
    output logic               [    POWER_W-1:0] amp_var_o,
    output logic                                 high_snr_o,
    output logic               [AVG_COUNT_W-1:0] avg_count_o,
    output logic               [PHASE_AVG_W-1:0] phase_avg_o,
    output logic signed        [POWER_AVG_W-1:0] power_avg_o,
    output logic                                 phase_lock_o,
    output logic                                 power_lock_o,
    output logic               [      CN0_W-1:0] cn0_o,
    output logic               [    TIMER_W-1:0] timer_o,
    output logic                                 lost_o,
    output logic                                 lost_event_o,
    output logic                                 pulled_o
);

  `include "lmk_assert.svh"

  // Wide adds and subtracts are split into a low and a high half in consecutive cycles, because
  // a 57-bit carry chain does not close at the clock. The averages stay below 2^53 (the unsigned
  // ones) or 2^54 in magnitude (PC), so every lane is taken as signed.
  localparam int unsigned LOW_W = 29;
  localparam int unsigned HIGH_W = POWER_W - LOW_W;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_CORR = 0;
  localparam int unsigned LANE_DIFF = 1;
  localparam int unsigned LANE_AMP = 2;
  localparam int unsigned LANE_VAR = 3;
  localparam int unsigned LANE_START = 34;
  localparam int unsigned ABS_LEN = 5;  // bit-aligned lengths take the correlation's magnitude
  localparam int unsigned WIDE_W = POWER_W + 3;  // SA and y with their sign
  localparam int unsigned LOG_OCTAVE = 256;
  localparam int unsigned AMP_SELECT = 512;  // C/N0 T of 4 on the amplitude estimator
  localparam int unsigned POWER_COUNT = 2;  // pairs before the power-lock value moves
  localparam int unsigned AVG_LIMIT = 31;  // pair count at which the weight reaches 2^-AVG_SHIFT
  localparam logic signed [POWER_AVG_W-1:0] POWER_LOW = -13'sd2048;
  localparam logic signed [POWER_AVG_W-1:0] POWER_HIGH = 13'sd1024;
  localparam logic signed [POWER_AVG_W-1:0] POWER_START = -13'sd1;  // just short of power lock
  localparam logic [PHASE_AVG_W-1:0] PHASE_START = PHASE_AVG_W'(1 << 17);
  localparam int unsigned MAG_SCALED_W = MAG_P_W + 16;

  // LOG DOMAIN
  function automatic logic [5:0] leading_one(input logic [POWER_W-1:0] value);
    logic [5:0] index;
    index = '0;
    for (int i = 0; i < POWER_W; i++) begin
      if (value[i]) begin
        index = 6'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [LOG_W-1:0] log_value(input logic [POWER_W-1:0] value,
                                                 input logic [5:0] lead);
    return (LOG_W'(lead) << 8) | LOG_W'(8'((value << (6'(POWER_W - 1) - lead)) >> (POWER_W - 9)));
  endfunction

  // Weight shift of the next pair from the pair count V, floor(log2(V + 1)) up to AVG_SHIFT
  function automatic logic [2:0] weight_shift(input logic [AVG_COUNT_W-1:0] count);
    if (count >= AVG_COUNT_W'(AVG_LIMIT)) return 3'(AVG_SHIFT);
    if (count >= AVG_COUNT_W'(15)) return 3'd4;
    if (count >= AVG_COUNT_W'(7)) return 3'd3;
    if (count >= AVG_COUNT_W'(3)) return 3'd2;
    if (count >= AVG_COUNT_W'(1)) return 3'd1;
    return 3'd0;
  endfunction

  // PAIR
  // A dump has a pair when the slot is in TRACK and the length equals NL, which the PRIME dump
  // and the initializing dump leave at zero.
  logic       pair;
  logic       pair_q;
  logic       power_move_q;
  logic [2:0] weight_q;

  assign pair = !seed_i && (len_last_i != '0) && (int_len_i == len_last_i);

  always_ff @(posedge clk_i) begin
    if (active_i && at_cycle(cycle_i, 4)) begin
      pair_q       <= pair;
      power_move_q <= pair && (avg_count_i >= AVG_COUNT_W'(POWER_COUNT));
      weight_q     <= weight_shift(avg_count_i);
    end
  end

  // AVERAGING LANES
  // Every lane runs from cycle 34 to 38 and each half works on registers only. A dump without a
  // pair feeds the old average, which leaves it unchanged.
  logic [LANES-1:0][POWER_W-1:0] new_q;
  logic [LANES-1:0][POWER_W-1:0] old_q;  // local copies of the slot's averages
  logic [LANES-1:0][LOW_W:0] diff_low_q;  // low half with the borrow on top
  logic [LANES-1:0][POWER_W+1:0] diff_q;
  logic [LANES-1:0][POWER_W-1:0] step_q;  // difference scaled by the averaging weight
  logic [LANES-1:0][LOW_W:0] sum_low_q;  // low half with the carry on top
  logic [LANES-1:0][POWER_W-1:0] avg_q;
  logic [LANES-1:0][LOW_W:0] diff_low;
  logic [LANES-1:0][HIGH_W+1:0] diff_high;
  logic [LANES-1:0][LOW_W:0] sum_low;
  logic [LANES-1:0][HIGH_W-1:0] sum_high;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign diff_low[lane] = {1'b0, new_q[lane][LOW_W-1:0]} - {1'b0, old_q[lane][LOW_W-1:0]};
    assign diff_high[lane] = (HIGH_W + 2)'($signed(
        new_q[lane][POWER_W-1:LOW_W]
    )) - (HIGH_W + 2)'($signed(
        old_q[lane][POWER_W-1:LOW_W]
    )) - (HIGH_W + 2)'(diff_low_q[lane][LOW_W]);
    assign sum_low[lane] = {1'b0, old_q[lane][LOW_W-1:0]} + {1'b0, step_q[lane][LOW_W-1:0]};
    assign sum_high[lane] = old_q[lane][POWER_W-1:LOW_W] + step_q[lane][POWER_W-1:LOW_W] +
        HIGH_W'(sum_low_q[lane][LOW_W]);

    always_ff @(posedge clk_i) begin
      if (active_i) begin
        if (at_cycle(cycle_i, LANE_START)) diff_low_q[lane] <= diff_low[lane];
        if (at_cycle(cycle_i, LANE_START + 1))
          diff_q[lane] <= {diff_high[lane], diff_low_q[lane][LOW_W-1:0]};
        if (at_cycle(cycle_i, LANE_START + 2)) begin
          step_q[lane] <= POWER_W'($signed(diff_q[lane]) >>> weight_q);
        end
        if (at_cycle(cycle_i, LANE_START + 3)) sum_low_q[lane] <= sum_low[lane];
        if (at_cycle(cycle_i, LANE_START + 4)) begin
          avg_q[lane] <= {sum_high[lane], sum_low_q[lane][LOW_W-1:0]};
        end
      end
    end
  end

  // COHERENT PAIR
  // The change D = PN << shP - s PP << PS is formed at the dump's scale, with s the sign that the
  // correlation takes, and squared on the shared multiplier.
  localparam int unsigned CHANGE_W = NORM_W + 14;

  logic signed [     MUL_W:0] corr_raw_q;
  logic        [ POWER_W-1:0] corr_new_q;
  logic signed [CHANGE_W-1:0] change_i_q;
  logic signed [CHANGE_W-1:0] change_q_q;
  logic        [ POWER_W-1:0] change_part_q;
  logic        [ POWER_W-1:0] change_last_q;
  logic        [     LOW_W:0] change_low_q;
  logic        [ POWER_W-1:0] diff_new_q;
  logic                       take_abs_q;
  logic                       flip;
  logic signed [CHANGE_W-1:0] prompt_i_scaled_q;
  logic signed [CHANGE_W-1:0] prompt_q_scaled_q;
  logic signed [CHANGE_W-1:0] prev_i_scaled_q;
  logic signed [CHANGE_W-1:0] prev_q_scaled_q;

  assign flip = take_abs_q && dot_i[MUL_W-1];

  // The terms are shifted a cycle ahead, because the previous values and their shift come from the
  // far state register.
  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 5)) take_abs_q <= (int_len_i >= LEN_W'(ABS_LEN)) || high_snr_i;
      if (at_cycle(cycle_i, 12)) begin
        prompt_i_scaled_q <= CHANGE_W'(prompt_i_i) <<< prompt_shift_i;
        prompt_q_scaled_q <= CHANGE_W'(prompt_q_i) <<< prompt_shift_i;
        prev_i_scaled_q <= CHANGE_W'(prev_i_i) <<< shift_last_i;
        prev_q_scaled_q <= CHANGE_W'(prev_q_i) <<< shift_last_i;
      end
      if (at_cycle(cycle_i, 13)) begin
        corr_raw_q <= flip ? -(MUL_W + 1)'(dot_i) : (MUL_W + 1)'(dot_i);
        change_i_q <= flip ? prompt_i_scaled_q + prev_i_scaled_q
                           : prompt_i_scaled_q - prev_i_scaled_q;
        change_q_q <= flip ? prompt_q_scaled_q + prev_q_scaled_q
                           : prompt_q_scaled_q - prev_q_scaled_q;
      end
      if (at_cycle(cycle_i, 15)) begin
        corr_new_q <= POWER_W'(corr_raw_q) << (prompt_shift_i + shift_last_i);
      end
      if (at_cycle(cycle_i, 18)) change_part_q <= POWER_W'(product_i);
      if (at_cycle(cycle_i, 19)) change_last_q <= POWER_W'(product_i);
      if (at_cycle(cycle_i, 20)) begin
        change_low_q <= {1'b0, change_part_q[LOW_W-1:0]} + {1'b0, change_last_q[LOW_W-1:0]};
      end
      if (at_cycle(cycle_i, 21)) begin
        logic [POWER_W:0] sum;
        sum = {
          {1'b0, change_part_q[POWER_W-1:LOW_W]} + {1'b0, change_last_q[POWER_W-1:LOW_W]}
              + (HIGH_W + 1)'(change_low_q[LOW_W]),
          change_low_q[LOW_W-1:0]
        };
        diff_new_q <= POWER_W'(sum >> 1);
      end
    end
  end

  assign change_i_o = MUL_W'(change_i_q);
  assign change_q_o = MUL_W'(change_q_q);

  // AMPLITUDE PAIR
  logic [MAG_SCALED_W-1:0] mag_scaled_q;
  logic [MAG_SCALED_W-1:0] mag_last_scaled_q;
  logic signed [MUL_W-1:0] mag_change_q;
  logic [POWER_W-1:0] amp_raw_q;
  logic [POWER_W-1:0] amp_new_q;
  logic [POWER_W-1:0] var_new_q;

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 23)) begin
        mag_scaled_q <= MAG_SCALED_W'(mag_i) << prompt_shift_i;
        mag_last_scaled_q <= MAG_SCALED_W'(mag_last_i) << shift_last_i;
      end
      if (at_cycle(cycle_i, 24)) begin
        mag_change_q <= MUL_W'(mag_scaled_q) - MUL_W'(mag_last_scaled_q);
      end
      if (at_cycle(cycle_i, 27)) amp_raw_q <= POWER_W'(product_i);
      if (at_cycle(cycle_i, 28)) begin
        amp_new_q <= amp_raw_q << (prompt_shift_i + shift_last_i);
      end
      if (at_cycle(cycle_i, 32)) var_new_q <= POWER_W'(product_i >>> 1);
    end
  end

  assign mag_change_o = mag_change_q;

  // LANE INPUTS
  // The slot's averages are copied next to the subtractors first, because the state register
  // that holds them is far away and drives most of the core.
  always_ff @(posedge clk_i) begin
    if (active_i && at_cycle(cycle_i, 33)) begin
      old_q[LANE_CORR] <= init_i ? '0 : power_corr_i;
      old_q[LANE_DIFF] <= init_i ? '0 : power_diff_i;
      old_q[LANE_AMP]  <= init_i ? '0 : amp_prod_i;
      old_q[LANE_VAR]  <= init_i ? '0 : amp_var_i;
      new_q[LANE_CORR] <= pair_q ? corr_new_q : (init_i ? '0 : power_corr_i);
      new_q[LANE_DIFF] <= pair_q ? diff_new_q : (init_i ? '0 : power_diff_i);
      new_q[LANE_AMP]  <= pair_q ? amp_new_q : (init_i ? '0 : amp_prod_i);
      new_q[LANE_VAR]  <= pair_q ? var_new_q : (init_i ? '0 : amp_var_i);
    end
  end

  // AVERAGING WEIGHT
  logic [AVG_COUNT_W-1:0] avg_count_q;

  always_ff @(posedge clk_i) begin
    if (active_i && at_cycle(cycle_i, 17)) begin
      if (!pair_q) begin
        avg_count_q <= '0;
      end else if (avg_count_i < AVG_COUNT_W'(AVG_LIMIT)) begin
        avg_count_q <= avg_count_i + 1'b1;
      end else begin
        avg_count_q <= AVG_COUNT_W'(AVG_LIMIT);
      end
    end
  end

  // PHASE LOCK
  // The phase-lock value averages the magnitude of the two-quadrant prompt angle.
  logic [PHASE_AVG_W-1:0] phase_avg_q;
  logic                   phase_pass_q;  // the phase-lock value is under the threshold

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 23)) begin
        logic signed [PHASE_AVG_W+1:0] angle;
        logic signed [PHASE_AVG_W+1:0] average;
        logic signed [PHASE_AVG_W+1:0] diff;
        angle = (PHASE_AVG_W + 2)'(angle_i);
        if (angle < 0) angle = -angle;
        average = $signed({2'b00, phase_avg_i});
        diff = angle - average;
        phase_avg_q <= init_i ? PHASE_START :
            PHASE_AVG_W'(average + (diff >>> phase_weight(int_len_i)));
      end
      if (at_cycle(cycle_i, 24)) phase_pass_q <= phase_avg_q < phase_threshold(int_len_i);
    end
  end

  // SUMS FOR C/N0 AND THE POWER-LOCK VALUE
  // SA = AP - 1.5 AV, y = x_A - 3.75 AV and the test PC > 2 PD, each in two halves on the new
  // averages.
  localparam int unsigned HIGH_WIDE_W = WIDE_W - LOW_W;

  logic signed [     LOW_W+2:0] sa_low_q;  // low half with a borrow of up to two
  logic signed [     LOW_W+2:0] power_low_q;
  logic        [       LOW_W:0] excess_low_q;
  logic signed [  WIDE_W-1:0] sa_q;
  logic signed [  WIDE_W-1:0] power_new_q;
  logic                         high_snr_q;
  logic        [ POWER_W-1:0] var_half;
  logic        [ POWER_W-1:0] var_quarter;
  logic        [  WIDE_W-1:0] var_four;

  assign var_half = avg_q[LANE_VAR] >> 1;
  assign var_quarter = avg_q[LANE_VAR] >> 2;
  assign var_four = WIDE_W'(avg_q[LANE_VAR]) << 2;

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 39)) begin
        sa_low_q <= (LOW_W + 3)'({1'b0, avg_q[LANE_AMP][LOW_W-1:0]})
                  - (LOW_W + 3)'({1'b0, avg_q[LANE_VAR][LOW_W-1:0]})
                  - (LOW_W + 3)'({1'b0, var_half[LOW_W-1:0]});
        power_low_q <= (LOW_W + 3)'({1'b0, new_q[LANE_AMP][LOW_W-1:0]})
                     - (LOW_W + 3)'({1'b0, var_four[LOW_W-1:0]})
                     + (LOW_W + 3)'({1'b0, var_quarter[LOW_W-1:0]});
        excess_low_q <= {1'b0, avg_q[LANE_CORR][LOW_W-1:0]}
                      - {avg_q[LANE_DIFF][LOW_W-2:0], 1'b0};
      end
      if (at_cycle(cycle_i, 40)) begin
        logic signed [HIGH_WIDE_W-1:0] sa_high;
        logic signed [HIGH_WIDE_W-1:0] power_high;
        logic signed [HIGH_WIDE_W-1:0] excess_high;
        sa_high = HIGH_WIDE_W'(avg_q[LANE_AMP][POWER_W-1:LOW_W])
                - HIGH_WIDE_W'(avg_q[LANE_VAR][POWER_W-1:LOW_W])
                - HIGH_WIDE_W'(var_half[POWER_W-1:LOW_W])
                + HIGH_WIDE_W'(sa_low_q >>> LOW_W);
        power_high = HIGH_WIDE_W'(new_q[LANE_AMP][POWER_W-1:LOW_W])
                   - HIGH_WIDE_W'(var_four[WIDE_W-1:LOW_W])
                   + HIGH_WIDE_W'(var_quarter[POWER_W-1:LOW_W])
                   + HIGH_WIDE_W'(power_low_q >>> LOW_W);
        excess_high = HIGH_WIDE_W'($signed(avg_q[LANE_CORR][POWER_W-1:LOW_W]))
                    - HIGH_WIDE_W'({avg_q[LANE_DIFF][POWER_W-1:LOW_W-1]})
                    - HIGH_WIDE_W'(excess_low_q[LOW_W]);
        sa_q <= {sa_high, sa_low_q[LOW_W-1:0]};
        power_new_q <= {power_high, power_low_q[LOW_W-1:0]};
        high_snr_q <= pair_q ? (!excess_high[HIGH_WIDE_W-1]
                                && ({excess_high, excess_low_q[LOW_W-1:0]} != '0))
                             : (!init_i && high_snr_i);
      end
    end
  end

  // C/N0
  // Both estimators run on every dump with a pair. The amplitude one is taken where it reads C/N0
  // T of 4 or more, and the same choice picks the dump's own value for the power-lock detector.
  logic        [          5:0] lead_corr_q;
  logic        [          5:0] lead_diff_q;
  logic        [          5:0] lead_var_q;
  logic        [          5:0] lead_sa_q;
  logic        [          5:0] lead_amp_y_q;
  logic        [          5:0] lead_corr_y_q;
  logic                        corr_ok_q;  // PC > 0 and PD > 0
  logic                        amp_ok_q;  // SA > 0 and AV > 0
  logic                        corr_y_ok_q;  // x_C > 0
  logic                        amp_y_ok_q;  // y > 0
  logic        [    LOG_W-1:0] log_corr_q;
  logic        [    LOG_W-1:0] log_diff_q;
  logic        [    LOG_W-1:0] log_var_q;
  logic        [    LOG_W-1:0] log_sa_q;
  logic        [    LOG_W-1:0] log_amp_y_q;
  logic        [    LOG_W-1:0] log_corr_y_q;
  logic signed [      LOG_W:0] ratio_corr_q;  // L_C
  logic signed [      LOG_W:0] ratio_amp_q;  // L_A
  logic signed [      LOG_W:0] ratio_corr_y_q;
  logic signed [      LOG_W:0] ratio_amp_y_q;
  logic signed [      LOG_W:0] log_ratio_q;
  logic signed [      LOG_W:0] power_ratio_q;
  logic                        cn0_zero_q;
  logic                        power_zero_q;
  logic        [    CN0_W-1:0] cn0_q;

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 41)) begin
        lead_corr_q <= leading_one(avg_q[LANE_CORR]);
        lead_diff_q <= leading_one(avg_q[LANE_DIFF]);
        lead_var_q <= leading_one(avg_q[LANE_VAR]);
        lead_sa_q <= leading_one(POWER_W'(sa_q));
        lead_amp_y_q <= leading_one(POWER_W'(power_new_q));
        lead_corr_y_q <= leading_one(new_q[LANE_CORR]);
        corr_ok_q <= !avg_q[LANE_CORR][POWER_W-1] && (avg_q[LANE_CORR] != '0)
                     && (avg_q[LANE_DIFF] != '0);
        amp_ok_q <= (sa_q > 0) && (avg_q[LANE_VAR] != '0);
        corr_y_ok_q <= !new_q[LANE_CORR][POWER_W-1] && (new_q[LANE_CORR] != '0);
        amp_y_ok_q <= power_new_q > 0;
      end
      if (at_cycle(cycle_i, 42)) begin
        log_corr_q <= log_value(avg_q[LANE_CORR], lead_corr_q);
        log_diff_q <= log_value(avg_q[LANE_DIFF], lead_diff_q);
        log_var_q <= log_value(avg_q[LANE_VAR], lead_var_q);
        log_sa_q <= log_value(POWER_W'(sa_q), lead_sa_q);
        log_amp_y_q <= log_value(POWER_W'(power_new_q), lead_amp_y_q);
        log_corr_y_q <= log_value(new_q[LANE_CORR], lead_corr_y_q);
      end
      if (at_cycle(cycle_i, 43)) begin
        ratio_corr_q <= $signed({1'b0, log_corr_q}) - $signed({1'b0, log_diff_q});
        ratio_amp_q <= $signed({1'b0, log_sa_q}) - $signed({1'b0, log_var_q})
                     - (LOG_W + 1)'(LOG_OCTAVE);
        ratio_corr_y_q <= $signed({1'b0, log_corr_y_q}) - $signed({1'b0, log_diff_q});
        ratio_amp_y_q <= $signed({1'b0, log_amp_y_q}) - $signed({1'b0, log_var_q})
                       - (LOG_W + 1)'(LOG_OCTAVE);
      end
      if (at_cycle(cycle_i, 44)) begin
        logic amplitude;
        amplitude = amp_ok_q && (ratio_amp_q >= $signed((LOG_W + 1)'(AMP_SELECT)));
        log_ratio_q <= (amplitude ? ratio_amp_q : ratio_corr_q)
            + $signed({1'b0, log_len(int_len_i)});
        power_ratio_q <= (amplitude ? ratio_amp_y_q : ratio_corr_y_q)
            + $signed({1'b0, log_len(int_len_i)});
        cn0_zero_q <= !amplitude && !corr_ok_q;
        power_zero_q <= amplitude ? !amp_y_ok_q : !(corr_y_ok_q && (avg_q[LANE_DIFF] != '0));
      end
      if (at_cycle(cycle_i, 49)) begin
        logic signed [PROD_W-1:0] scaled;
        scaled = product_i >>> 10;
        if (!pair_q) begin
          cn0_q <= init_i ? '0 : cn0_i;
        end else if (cn0_zero_q || (scaled < 0)) begin
          cn0_q <= '0;
        end else if (scaled > PROD_W'(65535)) begin
          cn0_q <= '1;
        end else begin
          cn0_q <= CN0_W'(scaled);
        end
      end
    end
  end

  assign log_ratio_o   = log_ratio_q;
  assign power_ratio_o = power_ratio_q;

  // POWER LOCK
  // This dump's C/N0 against the threshold, clamped to 8 dB below and 4 dB above it.
  logic signed [POWER_AVG_W-1:0] margin_q;
  logic signed [POWER_AVG_W-1:0] power_avg_q;
  logic                          power_lock_q;

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 50)) begin
        logic signed [PROD_W-1:0] scaled;
        logic signed [PROD_W-1:0] margin;
        scaled = product_i >>> 10;
        margin = scaled - $signed(PROD_W'(lock_threshold_i));
        if (power_zero_q || (margin < PROD_W'(POWER_LOW))) begin
          margin_q <= POWER_LOW;
        end else if (margin > PROD_W'(POWER_HIGH)) begin
          margin_q <= POWER_HIGH;
        end else begin
          margin_q <= POWER_AVG_W'(margin);
        end
      end
      if (at_cycle(cycle_i, 51)) begin
        logic signed [POWER_AVG_W:0] diff;
        diff = (POWER_AVG_W + 1)'(margin_q) - (POWER_AVG_W + 1)'(power_avg_i);
        if (init_i) begin
          power_avg_q <= POWER_START;
        end else if (power_move_q) begin
          power_avg_q <= POWER_AVG_W'((POWER_AVG_W + 1)'(power_avg_i)
                                      + (diff >>> power_weight(int_len_i)));
        end else begin
          power_avg_q <= power_avg_i;
        end
      end
      if (at_cycle(cycle_i, 52)) power_lock_q <= !power_avg_q[POWER_AVG_W-1];
    end
  end

  // A slot without power lock has no carrier to hold, so phase lock also needs power lock. Noise
  // alone passes the single-dump phase test at 20 ms on about one dump in three.
  logic phase_lock;

  assign phase_lock = phase_pass_q && power_lock_q;

  // LOSS TIMER AND HAND-OFF
  logic [TIMER_W-1:0] timer_q;
  logic               lost_q;
  logic               lost_event_q;
  logic               pulled_q;

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 53)) begin
        logic [TIMER_W:0] sum;
        sum = {1'b0, timer_i} + (TIMER_W + 1)'(int_len_i);
        lost_event_q <= 1'b0;
        if (phase_lock) begin
          timer_q <= '0;
          lost_q  <= 1'b0;
        end else begin
          timer_q <= sum[TIMER_W] ? '1 : sum[TIMER_W-1:0];
          lost_q  <= lost_i;
          if ((loss_time_i != '0) && !lost_i
              && ((sum[TIMER_W] ? {TIMER_W{1'b1}} : sum[TIMER_W-1:0]) >= loss_time_i)) begin
            lost_q       <= 1'b1;
            lost_event_q <= 1'b1;
          end
        end
      end
      if (at_cycle(cycle_i, 54)) begin
        pulled_q <= !lost_q && (pulled_i || (phase_lock && locked_i
                                && (avg_count_i >= AVG_COUNT_W'(PULL_COUNT))));
      end
    end
  end

  assign power_diff_o = avg_q[LANE_DIFF];
  assign power_corr_o = avg_q[LANE_CORR];
  assign amp_prod_o = avg_q[LANE_AMP];
  assign amp_var_o = avg_q[LANE_VAR];
  assign high_snr_o = high_snr_q;
  assign avg_count_o = avg_count_q;
  assign phase_avg_o = phase_avg_q;
  assign power_avg_o = power_avg_q;
  assign phase_lock_o = phase_lock;
  assign power_lock_o = power_lock_q;
  assign cn0_o = cn0_q;
  assign timer_o = timer_q;
  assign lost_o = lost_q;
  assign lost_event_o = lost_event_q;
  assign pulled_o = pulled_q;

  // ASSERTIONS
  if ((1 << AVG_COUNT_W) <= AVG_LIMIT) begin : g_count_width
    $error("AVG_COUNT_W cannot hold the pair count up to %0d", AVG_LIMIT);
  end

  // The averages keep their sign bits clear (PC may be negative), and the angle stays within a
  // quarter cycle and a little more, so its magnitude fits the phase-lock value.
  `LMK_ASSERT(AmplitudeAveragesFit, active_i && at_cycle(cycle_i, 39
              ) |-> !avg_q[LANE_AMP][POWER_W-1] && !avg_q[LANE_VAR][POWER_W-1]
              && !avg_q[LANE_DIFF][POWER_W-1], clk_i, rst_ni)
  `LMK_ASSERT(AngleFitsPhaseValue, active_i && at_cycle(cycle_i, 23
              ) |-> angle_i != {1'b1, {(ANGLE_W - 1) {1'b0}}}, clk_i, rst_ni)
  `LMK_ASSERT(PowerValueInRange, active_i && at_cycle(cycle_i, 52
              ) |-> (power_avg_q >= POWER_LOW) && (power_avg_q <= POWER_HIGH), clk_i, rst_ni)

endmodule
