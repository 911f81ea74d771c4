// Prompt powers, C/N0 in the log domain, lock detectors and the loss timer of one dump.
module lmk_loop_lock
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          active_i,          // a dump is in progress
    input  logic        [JOB_CYCLE_W-1:0] cycle_i,
    input  logic signed [     PROD_W-1:0] product_i,
    input  logic        [    SHIFT_W-1:0] prompt_shift_i,
    input  logic                          seed_i,            // the powers restart from this dump
    input  logic        [      LEN_W-1:0] int_len_i,         // actual length of the integration
    input  logic        [    POWER_W-1:0] power_i_i,         // averages of the slot's state
    input  logic        [    POWER_W-1:0] power_q_i,
    input  logic        [AVG_COUNT_W-1:0] avg_count_i,
    input  logic        [    TIMER_W-1:0] timer_i,
    input  logic                          lost_i,
    input  logic        [           15:0] lock_threshold_i,
    input  logic        [           15:0] loss_time_i,
    output logic signed [        LOG_W:0] log_ratio_o,       // multiplier operand on cycle 22
    output logic        [    POWER_W-1:0] power_i_o,
    output logic        [    POWER_W-1:0] power_q_o,
    output logic        [AVG_COUNT_W-1:0] avg_count_o,
    output logic                          phase_lock_o,
    output logic                          power_lock_o,
    output logic        [      CN0_W-1:0] cn0_o,
    output logic        [    TIMER_W-1:0] timer_o,
    output logic                          lost_o,
    output logic                          lost_event_o
);

  logic        [POWER_W-1:0] power_i_raw_q;
  logic        [POWER_W-1:0] power_q_raw_q;
  logic        [POWER_W-1:0] power_i_new_q;
  logic        [POWER_W-1:0] power_q_new_q;
  logic        [POWER_W-1:0] power_i_old_q;  // local copies of the slot's averages
  logic        [POWER_W-1:0] power_q_old_q;
  logic signed [POWER_W+1:0] diff_i_q;
  logic signed [POWER_W+1:0] diff_q_q;
  logic        [POWER_W-1:0] power_i_avg_q;
  logic        [POWER_W-1:0] power_q_avg_q;
  logic signed [  POWER_W:0] signal_q;
  logic                      phase_lock_q;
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

  function automatic logic [POWER_W-1:0] average(input logic [POWER_W-1:0] avg,
                                                 input logic signed [POWER_W+1:0] diff,
                                                 input logic [AVG_COUNT_W-1:0] shift);
    return POWER_W'($signed({2'b00, avg}) + (diff >>> shift));
  endfunction

  logic [AVG_COUNT_W-1:0] avg_count_q;

  // SCHEDULE
  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 13)) power_i_raw_q <= POWER_W'(product_i);
      if (at_cycle(cycle_i, 14)) power_q_raw_q <= POWER_W'(product_i);
      // The slot's averages are copied next to the subtractors first, because the state register
      // that holds them is far away and drives most of the core.
      if (at_cycle(cycle_i, 15)) begin
        power_i_new_q <= power_i_raw_q << (prompt_shift_i << 1);
        power_q_new_q <= power_q_raw_q << (prompt_shift_i << 1);
        power_i_old_q <= power_i_i;
        power_q_old_q <= power_q_i;
      end
      if (at_cycle(cycle_i, 16)) begin
        diff_i_q <= $signed({2'b00, power_i_new_q}) - $signed({2'b00, power_i_old_q});
        diff_q_q <= $signed({2'b00, power_q_new_q}) - $signed({2'b00, power_q_old_q});
      end
      if (at_cycle(cycle_i, 17)) begin
        power_i_avg_q <= seed_i ? power_i_new_q : average(power_i_old_q, diff_i_q, avg_count_i);
        power_q_avg_q <= seed_i ? power_q_new_q : average(power_q_old_q, diff_q_q, avg_count_i);
        if (seed_i) begin
          avg_count_q <= '0;
        end else if (avg_count_i < AVG_COUNT_W'(AVG_SHIFT)) begin
          avg_count_q <= avg_count_i + 1'b1;
        end else begin
          avg_count_q <= AVG_COUNT_W'(AVG_SHIFT);
        end
      end
      if (at_cycle(cycle_i, 18)) begin
        signal_q     <= $signed({1'b0, power_i_avg_q}) - $signed({1'b0, power_q_avg_q});
        phase_lock_q <= power_i_avg_q > (power_q_avg_q << 2);
      end
      if (at_cycle(cycle_i, 19)) begin
        lead_signal_q <= leading_one(POWER_W'(signal_q));
        lead_noise_q  <= leading_one(power_q_avg_q);
        cn0_zero_q    <= (signal_q <= 0) || (power_q_avg_q == '0);
      end
      if (at_cycle(cycle_i, 20)) begin
        log_signal_q <= log_value(POWER_W'(signal_q), lead_signal_q);
        log_noise_q  <= log_value(power_q_avg_q, lead_noise_q);
      end
      if (at_cycle(cycle_i, 21)) begin
        log_ratio_q <= $signed({1'b0, log_signal_q}) - $signed({1'b0, log_noise_q}) -
            (LOG_W + 1)'(256) + $signed({1'b0, log_len(int_len_i)});
      end
      if (at_cycle(cycle_i, 26)) begin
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
      if (at_cycle(cycle_i, 27)) begin
        power_lock_q <= cn0_q >= lock_threshold_i;
      end
      if (at_cycle(cycle_i, 28)) begin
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
  assign power_i_o = power_i_avg_q;
  assign power_q_o = power_q_avg_q;
  assign avg_count_o = avg_count_q;
  assign phase_lock_o = phase_lock_q;
  assign power_lock_o = power_lock_q;
  assign cn0_o = cn0_q;
  assign timer_o = timer_q;
  assign lost_o = lost_q;
  assign lost_event_o = lost_event_q;

endmodule
