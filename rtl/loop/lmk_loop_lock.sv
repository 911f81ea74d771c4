// Prompt powers, C/N0 in the log domain, lock detectors and the loss timer of one dump.
module lmk_loop_lock
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          active_i,          // a dump is in progress
    input  logic        [JOB_CYCLE_W-1:0] cycle_i,
    input  logic signed [     PROD_W-1:0] product_i,
    input  logic        [CORDIC_XY_W-2:0] cordic_x_i,        // prompt magnitude on cycle 22
    input  logic        [    SHIFT_W-1:0] prompt_shift_i,
    input  logic                          init_i,            // the dump initializes the slot
    input  logic                          seed_i,            // the powers restart from this dump
    input  logic        [      LEN_W-1:0] int_len_i,         // actual length of the integration
    input  logic        [    POWER_W-1:0] power_i_i,         // averages of the slot's state
    input  logic        [    POWER_W-1:0] power_q_i,
    input  logic        [    POWER_W-1:0] power_total_i,
    input  logic        [    POWER_W-1:0] power_diff_i,
    input  logic        [AVG_COUNT_W-1:0] avg_count_i,
    input  logic        [    MAG_L_W-1:0] mag_last_i,        // ML and NL of the slot's state
    input  logic        [      LEN_W-1:0] len_last_i,
    input  logic        [    TIMER_W-1:0] timer_i,
    input  logic                          lost_i,
    input  logic        [           15:0] lock_threshold_i,
    input  logic        [           15:0] loss_time_i,
    output logic signed [        LOG_W:0] log_ratio_o,       // multiplier operand on cycle 44
    output logic signed [      MUL_W-1:0] magnitude_o,       // multiplier operand on cycle 28
    output logic signed [      MUL_W-1:0] mag_diff_o,        // multiplier operand on cycle 29
    output logic        [    MAG_L_W-1:0] mag_o,
    output logic        [    POWER_W-1:0] power_i_o,
    output logic        [    POWER_W-1:0] power_q_o,
    output logic        [    POWER_W-1:0] power_total_o,
    output logic        [    POWER_W-1:0] power_diff_o,
    output logic        [AVG_COUNT_W-1:0] avg_count_o,
    output logic                          phase_lock_o,
    output logic                          power_lock_o,
    output logic        [      CN0_W-1:0] cn0_o,
    output logic        [    TIMER_W-1:0] timer_o,
    output logic                          lost_o,
    output logic                          lost_event_o
);

  // Wide adds and subtracts are split into a low and a high half in consecutive cycles, because
  // a 57-bit carry chain does not close at the clock in the whole design.
  localparam int unsigned LOW_W = 29;
  localparam int unsigned HIGH_W = POWER_W - LOW_W;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_I = 0;
  localparam int unsigned LANE_Q = 1;
  localparam int unsigned LANE_TOTAL = 2;
  localparam int unsigned LANE_DIFF = 3;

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
    localparam int unsigned START = (lane < LANE_TOTAL) ? 16 : 34;

    assign diff_low[lane] = {1'b0, new_q[lane][LOW_W-1:0]} - {1'b0, old_q[lane][LOW_W-1:0]};
    assign diff_high[lane] = {2'b00, new_q[lane][POWER_W-1:LOW_W]} -
        {2'b00, old_q[lane][POWER_W-1:LOW_W]} - (HIGH_W + 2)'(diff_low_q[lane][LOW_W]);
    assign sum_low[lane] = {1'b0, old_q[lane][LOW_W-1:0]} + {1'b0, step_q[lane][LOW_W-1:0]};
    assign sum_high[lane] = old_q[lane][POWER_W-1:LOW_W] + step_q[lane][POWER_W-1:LOW_W] +
        HIGH_W'(sum_low_q[lane][LOW_W]);

    always_ff @(posedge clk_i) begin
      if (active_i) begin
        if (at_cycle(cycle_i, START)) diff_low_q[lane] <= diff_low[lane];
        if (at_cycle(cycle_i, START + 1))
          diff_q[lane] <= {diff_high[lane], diff_low_q[lane][LOW_W-1:0]};
        if (at_cycle(cycle_i, START + 2)) begin
          step_q[lane] <= POWER_W'($signed(diff_q[lane]) >>> avg_count_i);
        end
        if (at_cycle(cycle_i, START + 3)) sum_low_q[lane] <= sum_low[lane];
        if (at_cycle(cycle_i, START + 4)) begin
          avg_q[lane] <= seed_i ? new_q[lane] : {sum_high[lane], sum_low_q[lane][LOW_W-1:0]};
        end
      end
    end
  end

  // PROMPT POWERS AND MAGNITUDE
  logic        [    POWER_W-1:0] power_i_raw_q;
  logic        [    POWER_W-1:0] power_q_raw_q;
  logic        [CORDIC_XY_W-2:0] mag_norm_q;
  logic        [    MAG_L_W-1:0] mag_q;  // M
  logic signed [      MAG_L_W:0] mag_diff_q;
  logic        [    POWER_W-1:0] total_new_q;
  logic                          same_len;

  assign same_len = !init_i && (int_len_i == len_last_i);

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 13)) power_i_raw_q <= POWER_W'(product_i);
      if (at_cycle(cycle_i, 14)) power_q_raw_q <= POWER_W'(product_i);
      // The slot's averages are copied next to the subtractors first, because the state register
      // that holds them is far away and drives most of the core.
      if (at_cycle(cycle_i, 15)) begin
        new_q[LANE_I] <= power_i_raw_q << (prompt_shift_i << 1);
        new_q[LANE_Q] <= power_q_raw_q << (prompt_shift_i << 1);
        old_q[LANE_I] <= power_i_i;
        old_q[LANE_Q] <= power_q_i;
        old_q[LANE_TOTAL] <= power_total_i;
        old_q[LANE_DIFF] <= power_diff_i;
      end
      if (at_cycle(cycle_i, 22)) mag_norm_q <= cordic_x_i;
      if (at_cycle(cycle_i, 23)) mag_q <= MAG_L_W'(mag_norm_q) << prompt_shift_i;
      if (at_cycle(cycle_i, 24)) begin
        mag_diff_q <= init_i ? '0 : $signed({1'b0, mag_q}) - $signed({1'b0, mag_last_i});
      end
      if (at_cycle(cycle_i, 32)) total_new_q <= POWER_W'(product_i >>> 8);
      if (at_cycle(cycle_i, 33)) begin
        new_q[LANE_TOTAL] <= total_new_q;
        new_q[LANE_DIFF] <= same_len ? POWER_W'(product_i >>> 8) : (init_i ? '0 : old_q[LANE_DIFF]);
      end
    end
  end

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
  logic        [    LOW_W:0] signal_low;
  logic        [   HIGH_W:0] signal_high;
  logic        [    LOW_W:0] signal_low_q;
  logic signed [  POWER_W:0] signal_q;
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

  assign signal_low = {1'b0, avg_q[LANE_TOTAL][LOW_W-1:0]} - {1'b0, avg_q[LANE_DIFF][LOW_W-1:0]};
  assign signal_high = {1'b0, avg_q[LANE_TOTAL][POWER_W-1:LOW_W]} -
      {1'b0, avg_q[LANE_DIFF][POWER_W-1:LOW_W]} - (HIGH_W + 1)'(signal_low_q[LOW_W]);

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 39)) signal_low_q <= signal_low;
      if (at_cycle(cycle_i, 40)) signal_q <= {signal_high, signal_low_q[LOW_W-1:0]};
      if (at_cycle(cycle_i, 41)) begin
        lead_signal_q <= leading_one(POWER_W'(signal_q));
        lead_noise_q  <= leading_one(avg_q[LANE_DIFF]);
        cn0_zero_q    <= (signal_q <= 0) || (avg_q[LANE_DIFF] == '0);
      end
      if (at_cycle(cycle_i, 42)) begin
        log_signal_q <= log_value(POWER_W'(signal_q), lead_signal_q);
        log_noise_q  <= log_value(avg_q[LANE_DIFF], lead_noise_q);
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
  assign magnitude_o = MUL_W'(mag_q);
  assign mag_diff_o = MUL_W'(mag_diff_q);
  assign mag_o = mag_q;
  assign power_i_o = avg_q[LANE_I];
  assign power_q_o = avg_q[LANE_Q];
  assign power_total_o = avg_q[LANE_TOTAL];
  assign power_diff_o = avg_q[LANE_DIFF];
  assign avg_count_o = avg_count_q;
  assign phase_lock_o = phase_lock_q;
  assign power_lock_o = power_lock_q;
  assign cn0_o = cn0_q;
  assign timer_o = timer_q;
  assign lost_o = lost_q;
  assign lost_event_o = lost_event_q;

endmodule
