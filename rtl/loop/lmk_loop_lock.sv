// Prompt powers, lag-one correlation, C/N0 in the log domain, lock detectors and the loss timer.
module lmk_loop_lock
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          active_i,          // a dump is in progress
    input  logic        [JOB_CYCLE_W-1:0] cycle_i,
    input  logic signed [     PROD_W-1:0] product_i,
    input  logic signed [      MUL_W-1:0] dot_i,             // FLL dot product from cycle 13
    input  logic signed [     NORM_W-1:0] prompt_i_i,        // PN
    input  logic signed [     NORM_W-1:0] prompt_q_i,
    input  logic signed [     NORM_W-1:0] prev_i_i,          // PP of the slot's state
    input  logic signed [     NORM_W-1:0] prev_q_i,
    input  logic        [    SHIFT_W-1:0] prompt_shift_i,
    input  logic        [    SHIFT_W-1:0] shift_last_i,      // PS of the slot's state
    input  logic                          init_i,            // the dump initializes the slot
    input  logic                          seed_i,            // the powers restart from this dump
    input  logic        [      LEN_W-1:0] int_len_i,         // actual length of the integration
    input  logic        [    POWER_W-1:0] power_i_i,         // averages of the slot's state
    input  logic        [    POWER_W-1:0] power_q_i,
    input  logic        [    POWER_W-1:0] power_diff_i,      // PD
    input  logic        [    POWER_W-1:0] power_corr_i,      // signed
    input  logic                          high_snr_i,        // 3 PC > 2 PT before this dump
    input  logic        [AVG_COUNT_W-1:0] avg_count_i,
    input  logic        [      LEN_W-1:0] len_last_i,        // NL of the slot's state
    input  logic        [    TIMER_W-1:0] timer_i,
    input  logic                          lost_i,
    input  logic                          pulled_i,          // H of the slot's state
    input  logic                          locked_i,          // both lock flags of the slot's state
    input  logic        [           15:0] lock_threshold_i,
    input  logic        [           15:0] loss_time_i,
    output logic signed [        LOG_W:0] log_ratio_o,       // multiplier operand on cycle 44
    output logic signed [      MUL_W-1:0] change_i_o,        // multiplier operand on cycle 14
    output logic signed [      MUL_W-1:0] change_q_o,        // multiplier operand on cycle 15
    output logic        [    POWER_W-1:0] power_i_o,
    output logic        [    POWER_W-1:0] power_q_o,
    output logic        [    POWER_W-1:0] power_diff_o,
    output logic        [    POWER_W-1:0] power_corr_o,
    output logic                          high_snr_o,
    output logic        [AVG_COUNT_W-1:0] avg_count_o,
    output logic                          phase_lock_o,
    output logic                          power_lock_o,
    output logic        [      CN0_W-1:0] cn0_o,
    output logic        [    TIMER_W-1:0] timer_o,
    output logic                          lost_o,
    output logic                          lost_event_o,
    output logic                          pulled_o
);

  // Wide adds and subtracts are split into a low and a high half in consecutive cycles, because
  // a 57-bit carry chain does not close at the clock in the whole design. Every lane is taken as
  // signed. The powers stay below 2^53, so their sign bits are zero.
  localparam int unsigned LOW_W = 29;
  localparam int unsigned HIGH_W = POWER_W - LOW_W;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_I = 0;
  localparam int unsigned LANE_Q = 1;
  localparam int unsigned LANE_DIFF = 2;
  localparam int unsigned LANE_CORR = 3;
  localparam int unsigned ABS_LEN = 5;  // bit-aligned lengths take the correlation's magnitude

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

  // AVERAGING LANES
  // Lanes I and Q run from cycle 15 to 20, lanes TOTAL and DIFF from cycle 33 to 38. Each half
  // works on registers only.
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
    localparam int unsigned START = (lane < LANE_DIFF) ? 16 : 34;
    logic [AVG_COUNT_W-1:0] weight;

    // The C/N0 lanes settle at 1/32, the lock detector's at 1/16
    assign weight = ((lane >= LANE_DIFF) && (avg_count_i == AVG_COUNT_W'(AVG_SHIFT))) ?
        AVG_COUNT_W'(AVG_SHIFT + 1) : avg_count_i;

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
        if (at_cycle(cycle_i, START)) diff_low_q[lane] <= diff_low[lane];
        if (at_cycle(cycle_i, START + 1))
          diff_q[lane] <= {diff_high[lane], diff_low_q[lane][LOW_W-1:0]};
        if (at_cycle(cycle_i, START + 2)) begin
          step_q[lane] <= POWER_W'($signed(diff_q[lane]) >>> weight);
        end
        if (at_cycle(cycle_i, START + 3)) sum_low_q[lane] <= sum_low[lane];
        if (at_cycle(cycle_i, START + 4)) begin
          avg_q[lane] <= seed_i ? new_q[lane] : {sum_high[lane], sum_low_q[lane][LOW_W-1:0]};
        end
      end
    end
  end

  // LAG-ONE CORRELATION AND PROMPT CHANGE
  // The change D = PN << shP - s PP << PS is formed at the dump's scale, with s the sign that the
  // correlation takes, and squared on the shared multiplier.
  localparam int unsigned CHANGE_W = NORM_W + 14;

  logic        [ POWER_W-1:0] power_i_raw_q;
  logic        [ POWER_W-1:0] power_q_raw_q;
  logic signed [     MUL_W:0] corr_raw_q;
  logic        [ POWER_W-1:0] corr_new_q;
  logic signed [CHANGE_W-1:0] change_i_q;
  logic signed [CHANGE_W-1:0] change_q_q;
  logic        [ POWER_W-1:0] change_part_q;
  logic        [ POWER_W-1:0] diff_new_q;
  logic                       same_len;
  logic                       take_abs;
  logic                       flip;
  logic signed [CHANGE_W-1:0] prompt_i_scaled_q;
  logic signed [CHANGE_W-1:0] prompt_q_scaled_q;
  logic signed [CHANGE_W-1:0] prev_i_scaled_q;
  logic signed [CHANGE_W-1:0] prev_q_scaled_q;

  assign same_len = !init_i && (int_len_i == len_last_i);
  assign take_abs = (int_len_i >= LEN_W'(ABS_LEN)) || high_snr_i;
  assign flip = take_abs && dot_i[MUL_W-1];

  // The terms are shifted a cycle ahead, because the previous values and their shift come from the
  // far state register.
  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 12)) begin
        prompt_i_scaled_q <= CHANGE_W'(prompt_i_i) <<< prompt_shift_i;
        prompt_q_scaled_q <= CHANGE_W'(prompt_q_i) <<< prompt_shift_i;
        prev_i_scaled_q <= CHANGE_W'(prev_i_i) <<< shift_last_i;
        prev_q_scaled_q <= CHANGE_W'(prev_q_i) <<< shift_last_i;
      end
      if (at_cycle(cycle_i, 13)) begin
        power_i_raw_q <= POWER_W'(product_i);
        corr_raw_q <= flip ? -(MUL_W + 1)'(dot_i) : (MUL_W + 1)'(dot_i);
        change_i_q <= flip ? prompt_i_scaled_q + prev_i_scaled_q
                           : prompt_i_scaled_q - prev_i_scaled_q;
        change_q_q <= flip ? prompt_q_scaled_q + prev_q_scaled_q
                           : prompt_q_scaled_q - prev_q_scaled_q;
      end
      if (at_cycle(cycle_i, 14)) power_q_raw_q <= POWER_W'(product_i);
      // The slot's averages are copied next to the subtractors first, because the state register
      // that holds them is far away and drives most of the core.
      if (at_cycle(cycle_i, 15)) begin
        new_q[LANE_I] <= power_i_raw_q << (prompt_shift_i << 1);
        new_q[LANE_Q] <= power_q_raw_q << (prompt_shift_i << 1);
        corr_new_q <= POWER_W'(corr_raw_q) << (prompt_shift_i + shift_last_i);
        old_q[LANE_I] <= power_i_i;
        old_q[LANE_Q] <= power_q_i;
        old_q[LANE_DIFF] <= power_diff_i;
        old_q[LANE_CORR] <= power_corr_i;
      end
      if (at_cycle(cycle_i, 18)) change_part_q <= POWER_W'(product_i);
      if (at_cycle(cycle_i, 19)) diff_new_q <= (change_part_q + POWER_W'(product_i)) >> 1;
      if (at_cycle(cycle_i, 33)) begin
        new_q[LANE_DIFF] <= same_len ? diff_new_q : (init_i ? '0 : old_q[LANE_DIFF]);
        new_q[LANE_CORR] <= same_len ? corr_new_q : (init_i ? '0 : old_q[LANE_CORR]);
      end
    end
  end

  assign change_i_o = MUL_W'(change_i_q);
  assign change_q_o = MUL_W'(change_q_q);

  // AVERAGING WEIGHT
  logic [AVG_COUNT_W-1:0] avg_count_q;

  always_ff @(posedge clk_i) begin
    if (active_i && at_cycle(cycle_i, 17)) begin
      if (seed_i) begin
        avg_count_q <= '0;
      end else if (avg_count_i < AVG_COUNT_W'(AVG_SHIFT)) begin
        avg_count_q <= avg_count_i + 1'b1;
      end else begin
        avg_count_q <= AVG_COUNT_W'(AVG_SHIFT);
      end
    end
  end

  // PHASE LOCK
  // The margin is 4 PQ - PI, negative for phase lock.
  logic [   LOW_W:0] margin_low;
  logic [HIGH_W+2:0] margin_high;
  logic [   LOW_W:0] margin_low_q;
  logic              phase_lock_q;

  assign margin_low = {1'b0, avg_q[LANE_Q][LOW_W-3:0], 2'b00} - {1'b0, avg_q[LANE_I][LOW_W-1:0]};
  assign margin_high = {1'b0, avg_q[LANE_Q][POWER_W-1:LOW_W-2]} -
      (HIGH_W + 3)'(avg_q[LANE_I][POWER_W-1:LOW_W]) - (HIGH_W + 3)'(margin_low_q[LOW_W]);

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 21)) margin_low_q <= margin_low;
      if (at_cycle(cycle_i, 22)) phase_lock_q <= margin_high[HIGH_W+2];
    end
  end

  // C/N0
  // The slot is strong for the next dump when PC > 2 PD.
  logic signed [  POWER_W:0] corr;
  logic        [    LOW_W:0] excess_low;
  logic        [ HIGH_W+1:0] excess_high;
  logic        [    LOW_W:0] excess_low_q;
  logic                      high_snr_q;
  logic        [        5:0] lead_signal_q;
  logic        [        5:0] lead_noise_q;
  logic        [  LOG_W-1:0] log_signal_q;
  logic        [  LOG_W-1:0] log_noise_q;
  logic                      cn0_zero_q;
  logic signed [    LOG_W:0] log_ratio_q;
  logic        [  CN0_W-1:0] cn0_q;
  logic                      power_lock_q;
  logic        [TIMER_W-1:0] timer_q;
  logic                      lost_q;
  logic                      lost_event_q;
  logic                      pulled_q;

  assign corr = (POWER_W + 1)'($signed(avg_q[LANE_CORR]));
  assign excess_low = {1'b0, avg_q[LANE_CORR][LOW_W-1:0]} - {avg_q[LANE_DIFF][LOW_W-2:0], 1'b0};
  assign excess_high = (HIGH_W + 2)'($signed(corr[POWER_W:LOW_W])) -
      (HIGH_W + 2)'({1'b0, avg_q[LANE_DIFF][POWER_W-1:LOW_W-1]}) - (HIGH_W + 2)'(excess_low_q[LOW_W]);

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 41)) begin
        lead_signal_q <= leading_one(avg_q[LANE_CORR]);
        lead_noise_q  <= leading_one(avg_q[LANE_DIFF]);
        cn0_zero_q    <= (corr <= 0) || (avg_q[LANE_DIFF] == '0);
        excess_low_q  <= excess_low;
      end
      if (at_cycle(cycle_i, 42)) begin
        log_signal_q <= log_value(avg_q[LANE_CORR], lead_signal_q);
        log_noise_q  <= log_value(avg_q[LANE_DIFF], lead_noise_q);
        high_snr_q   <= !excess_high[HIGH_W+1] && ({excess_high, excess_low_q[LOW_W-1:0]} != '0);
      end
      if (at_cycle(cycle_i, 43)) begin
        log_ratio_q <= $signed({1'b0, log_signal_q}) - $signed({1'b0, log_noise_q}) +
            $signed({1'b0, log_len(int_len_i)});
      end
      if (at_cycle(cycle_i, 48)) begin
        logic signed [PROD_W-1:0] scaled;
        scaled = product_i >>> 10;
        if (cn0_zero_q || (scaled < 0)) begin
          cn0_q <= '0;
        end else if (scaled > PROD_W'(65535)) begin
          cn0_q <= '1;
        end else begin
          cn0_q <= CN0_W'(scaled);
        end
      end
      if (at_cycle(cycle_i, 49)) begin
        power_lock_q <= cn0_q >= lock_threshold_i;
      end
      if (at_cycle(cycle_i, 51)) begin
        pulled_q <= !lost_q && (pulled_i || (phase_lock_q && power_lock_q && locked_i
                                && (avg_count_i == AVG_COUNT_W'(AVG_SHIFT))));
      end
      if (at_cycle(cycle_i, 50)) begin
        logic [TIMER_W:0] sum;
        sum = {1'b0, timer_i} + (TIMER_W + 1)'(int_len_i);
        lost_event_q <= 1'b0;
        if (phase_lock_q && power_lock_q) begin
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
    end
  end

  assign log_ratio_o = log_ratio_q;
  assign power_i_o = avg_q[LANE_I];
  assign power_q_o = avg_q[LANE_Q];
  assign power_diff_o = avg_q[LANE_DIFF];
  assign power_corr_o = avg_q[LANE_CORR];
  assign high_snr_o = high_snr_q;
  assign avg_count_o = avg_count_q;
  assign phase_lock_o = phase_lock_q;
  assign power_lock_o = power_lock_q;
  assign cn0_o = cn0_q;
  assign timer_o = timer_q;
  assign lost_o = lost_q;
  assign lost_event_o = lost_event_q;
  assign pulled_o = pulled_q;

endmodule
