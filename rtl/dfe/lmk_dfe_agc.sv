// Magnitude histogram of the raw input and the gain word it steers.
module lmk_dfe_agc
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,   // one cycle after the strobe
    input  logic                                   count_i,   // sample_i enters the histogram
    input  fe_sample_t                             sample_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dfe_cfg_t                               cfg_i,     // mixer and filter fields unused
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [HIST_BINS-1:0][HIST_W-1:0] hist_o,
    output logic       [   GAIN_W-1:0]             gain_o
);

  `include "lmk_assert.svh"

  localparam int unsigned WINDOW_BASE = 8;
  localparam int unsigned WINDOW_W = WINDOW_BASE + 16;
  localparam int unsigned MAG_W = FE_W;
  localparam int unsigned GAIN_STEP_W = GAIN_W + 2;
  localparam int unsigned TOP_BIN = HIST_BINS - 1;
  localparam logic [HIST_W-1:0] COUNT_MAX = '1;

  // BINS
  function automatic logic [1:0] bin_of(input logic signed [FE_W-1:0] value);
    logic [MAG_W-1:0] magnitude;
    magnitude = value[FE_W-1] ? MAG_W'(-value) : MAG_W'(value);
    if (magnitude >= MAG_W'(6)) begin
      bin_of = 2'd3;
    end else begin
      bin_of = magnitude[2:1];
    end
  endfunction

  logic [1:0] bin_i;
  logic [1:0] bin_q;

  assign bin_i = bin_of(sample_i.i);
  assign bin_q = bin_of(sample_i.q);

  // WINDOW
  logic [WINDOW_W-1:0] window_count_q;
  logic [WINDOW_W-1:0] window_last;
  logic                window_end;

  assign window_last = (WINDOW_W'(1 << WINDOW_BASE) << cfg_i.agc_window) - 1'b1;
  assign window_end  = valid_i && (window_count_q >= window_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
    end else if (valid_i) begin
      window_count_q <= window_end ? '0 : window_count_q + 1'b1;
    end
  end

  // COUNTS
  logic [HIST_BINS-1:0][HIST_W-1:0] count_q;
  logic [HIST_BINS-1:0][HIST_W-1:0] count_d;
  logic [HIST_BINS-1:0][HIST_W-1:0] hist_q;
  logic                             publish_q;

  always_comb begin
    for (int b = 0; b < HIST_BINS; b++) begin
      logic [HIST_W:0] sum;
      sum = {1'b0, count_q[b]} + (HIST_W + 1)'(bin_i == 2'(b)) + (HIST_W + 1)'(bin_q == 2'(b));
      // The blanker's decision comes late, so it only picks between the sums.
      if (!count_i) begin
        count_d[b] = count_q[b];
      end else begin
        count_d[b] = sum[HIST_W] ? COUNT_MAX : sum[HIST_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      hist_q    <= '0;
      publish_q <= 1'b0;
    end else begin
      publish_q <= window_end;
      if (valid_i) begin
        count_q <= window_end ? '0 : count_d;
      end
      if (window_end) begin
        hist_q <= count_d;
      end
    end
  end

  // GAIN STEP
  // The target and dead band are copied in the window's last cycle, which reads them there, and
  // the published top count is compared with the copies in the next cycle, where the step and
  // clamp follow, so the gain still appears on schedule. The register file's flops sit far across
  // the die, so no comparison waits on them.
  logic        [       HIST_W:0] upper;  // target + dead band on the port, for the assertion
  logic        [     HIST_W-1:0] target_q;
  logic        [     HIST_W-1:0] deadband_q;
  logic                          step_down;
  logic                          step_up;
  logic signed [GAIN_STEP_W-1:0] stepped;
  logic signed [GAIN_STEP_W-1:0] raised;
  logic        [     GAIN_W-1:0] gain_q;
  logic        [     GAIN_W-1:0] gain_d;

  assign upper = {1'b0, cfg_i.agc_target} + {1'b0, cfg_i.agc_deadband};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q   <= '0;
      deadband_q <= '0;
    end else if (window_end) begin
      target_q   <= cfg_i.agc_target;
      deadband_q <= cfg_i.agc_deadband;
    end
  end

  // Decision, on the count published in the previous cycle
  assign step_down = {1'b0, hist_q[TOP_BIN]} > {1'b0, target_q} + {1'b0, deadband_q};
  assign step_up   = {1'b0, hist_q[TOP_BIN]} + {1'b0, deadband_q} < {1'b0, target_q};

  // Step and clamp, formed for each outcome beside the decision, which only picks one
  logic [2:0][GAIN_W-1:0] clamped;  // gain after a step down, no step and a step up

  always_comb begin
    for (int o = 0; o < 3; o++) begin
      stepped = $signed({2'b00, gain_q}) + $signed(GAIN_STEP_W'(o - 1));
      raised = (stepped < $signed({2'b00, cfg_i.gain_min})) ? $signed({2'b00, cfg_i.gain_min}) :
          stepped;
      clamped[o] = (raised > $signed({2'b00, cfg_i.gain_max})) ? cfg_i.gain_max : GAIN_W'(raised);
    end
    gain_d = step_down ? clamped[0] : (step_up ? clamped[2] : clamped[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else if (cfg_i.agc_manual) begin
      gain_q <= cfg_i.gain_manual;
    end else if (publish_q) begin
      gain_q <= gain_d;
    end
  end

  assign hist_o = hist_q;
  assign gain_o = gain_q;

  // ASSERTIONS
  `LMK_ASSERT(GainInLimits, ($past(publish_q) && !$past(cfg_i.agc_manual) && ($past(cfg_i.gain_min)
                            <= $past(cfg_i.gain_max))) |-> ((gain_q >= $past(cfg_i.gain_min)
                            ) && (gain_q <= $past(cfg_i.gain_max))), clk_i, rst_ni)
  `LMK_ASSERT(OneStep, !(step_down && step_up), clk_i, rst_ni)
  `LMK_ASSERT(StepFromPublished, $past(window_end)
                                 |-> (step_down == ({1'b0, hist_q[TOP_BIN]} > $past(upper))),
              clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(GainKnown, gain_o, clk_i, rst_ni)

endmodule
