// Carrier filters, carrier aiding and the code rate and code step of one dump.
module lmk_loop_filter
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          active_i,       // a dump is in progress
    input  logic        [JOB_CYCLE_W-1:0] cycle_i,
    input  logic signed [     PROD_W-1:0] product_i,
    input  logic                          third_order_i,  // the profile's PLL order is 3
    input  logic                          fll_i,          // the profile's FLL assistance
    input  logic                          init_i,         // the dump initializes the slot
    input  logic                          from_clone_i,
    input  logic                          run_i,          // the PLL and FLL terms apply
    input  logic                          coast_i,        // F and A update
    input  logic                          dll_i,          // W and RC update
    input  band_e                         band_i,
    input  logic        [      LEN_W-1:0] length_i,       // actual length of the integration
    input  logic        [      LEN_W-1:0] next_len_i,     // length of the next integration
    input  logic        [     FRAC_W-1:0] carr_rate_i,    // the dump's rates
    input  logic        [     FRAC_W-1:0] code_rate_i,
    input  logic signed [    INTEG_W-1:0] freq_i,         // F after the aiding rules
    input  logic signed [     FRAC_W-1:0] aid_i,          // aid of the commit
    input  logic signed [    INTEG_W-1:0] accel_i,
    input  logic signed [     FRAC_W-1:0] carr_ref_i,
    input  logic        [     FRAC_W-1:0] code_ref_i,
    input  logic        [ CODE_REM_W-1:0] code_rem_i,
    input  logic signed [ CODE_INT_W-1:0] code_int_i,
    output logic signed [     STEP_W-1:0] step_o,
    output logic signed [    INTEG_W-1:0] freq_o,
    output logic signed [    INTEG_W-1:0] accel_o,
    output logic signed [     FRAC_W-1:0] carr_rate_o,
    output logic signed [       FRAC_W:0] delta_o,        // multiplier operand on cycle 44
    output logic        [     FRAC_W-1:0] code_rate_o,
    output logic        [CODE_FRAC_W-1:0] code_frac_o,    // multiplier operand on cycle 67
    output logic        [  SAMPLES_W-1:0] samples_o,
    output logic signed [     STEP_W-1:0] code_step_o,
    output logic        [ CODE_REM_W-1:0] code_rem_o,
    output logic signed [ CODE_INT_W-1:0] code_int_o
);

  localparam int unsigned SCALED_W = INTEG_W + LEN_W + 1;
  localparam int unsigned CODE_W = FRAC_W + CODE_FRAC_W + 2;
  localparam int unsigned AID_W = 40;
  localparam int unsigned TERM_W = 42;
  localparam int unsigned SAMPLES_PER_MS = 10000;
  localparam int unsigned SUM_W = INTEG_W + 2;  // integrator sums
  localparam int unsigned LOW_W = INTEG_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  logic signed [     STEP_W-1:0] step_q;
  logic signed [    INTEG_W-1:0] t2_q;
  logic signed [    INTEG_W-1:0] t3_q;
  logic signed [    INTEG_W-1:0] g1_q;
  logic signed [    INTEG_W-1:0] g2_q;
  logic        [        LOW_W:0] freq_low_q;      // low half of the sum in progress with its carry
  logic        [        LOW_W:0] accel_low_q;
  logic        [      SUM_W-1:0] freq_t2_q;       // F + T2
  logic        [      SUM_W-1:0] accel_t3_q;      // A + T3
  logic signed [    INTEG_W-1:0] accel_new_q;
  logic signed [   SCALED_W-1:0] accel_scaled_q;
  logic signed [    INTEG_W+1:0] freq_part_q;
  logic        [        LOW_W:0] scaled_low_q;    // low half of F plus L A with its carry
  logic signed [    INTEG_W-1:0] freq_new_q;
  logic signed [     FRAC_W-1:0] carr_filter_q;   // sat_32(F >>> (16 + b))
  logic signed [     FRAC_W-1:0] carr_out_q;
  logic signed [       FRAC_W:0] delta_q;
  logic signed [     FRAC_W-1:0] carr_base_q;     // rate that the carrier change is taken from
  logic signed [      AID_W-1:0] aid_term_q;
  logic signed [     TERM_W-1:0] dll_term_q;
  logic        [     FRAC_W-1:0] code_base_q;     // code rate that the aiding is added to
  logic signed [     CODE_W-1:0] code_aided_q;    // base code rate plus the carrier aiding
  logic signed [ CODE_INT_W-1:0] code_int_new_q;
  logic        [     FRAC_W-1:0] code_out_q;
  logic        [CODE_FRAC_W-1:0] code_frac_q;
  logic signed [     STEP_W-1:0] code_step_q;
  logic        [ CODE_REM_W-1:0] code_rem_new_q;
  logic signed [    INTEG_W-1:0] freq_out;
  logic signed [    INTEG_W-1:0] accel_out;

  function automatic logic signed [INTEG_W-1:0] scaled_term(input logic signed [PROD_W-1:0] value);
    return INTEG_W'(value >>> 16);
  endfunction

  // HALF SUMS
  // Every integrator sum adds its low halves in one cycle and its high halves with the carry in
  // the next, because a 50-bit carry chain does not close at the clock in the whole design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LOW_W-1:0] low_half(input logic [SUM_W-1:0] value);
    return value[LOW_W-1:0];
  endfunction

  function automatic logic [HIGH_W-1:0] high_half(input logic [SUM_W-1:0] value);
    return value[SUM_W-1:LOW_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LOW_W:0] low_sum(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b);
    return (LOW_W + 1)'(low_half(a)) + (LOW_W + 1)'(low_half(b));
  endfunction

  function automatic logic [SUM_W-1:0] full_sum(input logic [SUM_W-1:0] a,
                                                input logic [SUM_W-1:0] b,
                                                input logic [LOW_W:0] low);
    return {high_half(a) + high_half(b) + HIGH_W'(low[LOW_W]), low[LOW_W-1:0]};
  endfunction

  logic [SUM_W-1:0] freq_wide;
  logic [SUM_W-1:0] accel_wide;
  logic [SUM_W-1:0] t2_wide;
  logic [SUM_W-1:0] t3_wide;
  logic [SUM_W-1:0] g1_wide;
  logic [SUM_W-1:0] g2_wide;

  assign freq_wide = SUM_W'(freq_i);
  assign accel_wide = SUM_W'(accel_i);
  assign t2_wide = SUM_W'(t2_q);
  assign t3_wide = SUM_W'(t3_q);
  assign g1_wide = SUM_W'(g1_q);
  assign g2_wide = SUM_W'(g2_q);

  // INTEGRATORS
  always_comb begin
    // The first-dump rule for F is taken with the aiding rules, ahead of the filter.
    if (init_i) begin
      freq_out  = freq_i;
      accel_out = from_clone_i ? accel_i : '0;
    end else if (coast_i) begin
      freq_out  = freq_new_q;
      accel_out = accel_new_q;
    end else begin
      freq_out  = freq_i;
      accel_out = accel_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 28)) begin
        logic signed [PROD_W-1:0] raw;
        raw = product_i >>> 28;
        if (raw > PROD_W'(32767)) begin
          step_q <= 16'sh7fff;
        end else if (raw < -PROD_W'(32768)) begin
          step_q <= -16'sh8000;
        end else begin
          step_q <= STEP_W'(raw);
        end
      end
      if (at_cycle(cycle_i, 29)) t2_q <= run_i ? scaled_term(product_i) : '0;
      if (at_cycle(cycle_i, 30)) t3_q <= (run_i && third_order_i) ? scaled_term(product_i) : '0;
      if (at_cycle(cycle_i, 35)) g2_q <= (run_i && fll_i) ? scaled_term(product_i) : '0;
      if (at_cycle(cycle_i, 36)) g1_q <= (run_i && fll_i) ? scaled_term(product_i) : '0;

      // The integrators take T2 and T3 while the FLL products are on their way.
      if (at_cycle(cycle_i, 30)) freq_low_q <= low_sum(freq_wide, t2_wide);
      if (at_cycle(cycle_i, 31)) begin
        freq_t2_q <= full_sum(freq_wide, t2_wide, freq_low_q);
        accel_low_q <= low_sum(accel_wide, t3_wide);
      end
      if (at_cycle(cycle_i, 32)) accel_t3_q <= full_sum(accel_wide, t3_wide, accel_low_q);
      if (at_cycle(cycle_i, 36)) accel_low_q <= low_sum(accel_t3_q, g2_wide);
      if (at_cycle(cycle_i, 37)) begin
        accel_new_q <= saturate_integ(full_sum(accel_t3_q, g2_wide, accel_low_q));
        freq_low_q <= low_sum(freq_t2_q, g1_wide);
      end

      // A is per ms, so F moves by the length times A.
      if (at_cycle(cycle_i, 38)) begin
        accel_scaled_q <= SCALED_W'(accel_new_q) * $signed({1'b0, length_i});
        freq_part_q <= full_sum(freq_t2_q, g1_wide, freq_low_q);
      end
      if (at_cycle(cycle_i, 39)) begin
        scaled_low_q <= (LOW_W + 1)'(freq_part_q[LOW_W-1:0])
                      + (LOW_W + 1)'(accel_scaled_q[LOW_W-1:0]);
      end
      if (at_cycle(cycle_i, 40)) begin
        logic signed [SCALED_W:0] sum;
        logic signed [SCALED_W:0] top;
        top = (SCALED_W + 1)'({1'b0, {(INTEG_W - 1) {1'b1}}});
        sum[SCALED_W:LOW_W] = (SCALED_W + 1 - LOW_W)'(freq_part_q >>> LOW_W)
                            + (SCALED_W + 1 - LOW_W)'(accel_scaled_q >>> LOW_W)
                            + (SCALED_W + 1 - LOW_W)'(scaled_low_q[LOW_W]);
        sum[LOW_W-1:0] = scaled_low_q[LOW_W-1:0];
        if (sum > top) begin
          freq_new_q <= INTEG_W'(top);
        end else if (sum < -top - 1) begin
          freq_new_q <= INTEG_W'(-top - 1);
        end else begin
          freq_new_q <= INTEG_W'(sum);
        end
      end
      if (at_cycle(cycle_i, 41)) begin
        logic signed [INTEG_W-1:0] rate;
        carr_base_q <= $signed(init_i ? carr_rate_i : carr_ref_i);
        rate = freq_out >>> (16 + int'(band_i));
        if (rate > INTEG_W'(32'sh7fffffff)) begin
          carr_filter_q <= 32'sh7fffffff;
        end else if (rate < INTEG_W'(-33'sh80000000)) begin
          carr_filter_q <= -32'sh80000000;
        end else begin
          carr_filter_q <= FRAC_W'(rate);
        end
      end
      if (at_cycle(cycle_i, 42)) begin
        logic signed [FRAC_W:0] rate;
        rate = (FRAC_W + 1)'(carr_filter_q) + (FRAC_W + 1)'(aid_i);
        if (rate > (FRAC_W + 1)'(32'sh7fffffff)) begin
          carr_out_q <= 32'sh7fffffff;
        end else if (rate < -(FRAC_W + 1)'(33'sh80000000)) begin
          carr_out_q <= -32'sh80000000;
        end else begin
          carr_out_q <= FRAC_W'(rate);
        end
      end
      if (at_cycle(cycle_i, 43)) begin
        delta_q <= (FRAC_W + 1)'(carr_out_q) - (FRAC_W + 1)'(carr_base_q);
      end

      // CODE RATE WITH 16 BITS BELOW THE NCO'S
      if (at_cycle(cycle_i, 46)) code_base_q <= init_i ? code_rate_i : code_ref_i;
      if (at_cycle(cycle_i, 48)) aid_term_q <= AID_W'(product_i >>> 24);
      if (at_cycle(cycle_i, 49)) begin
        code_aided_q <= (CODE_W'({1'b0, code_base_q}) <<< CODE_FRAC_W) + CODE_W'(aid_term_q);
      end
      if (at_cycle(cycle_i, 65)) begin
        logic signed [CODE_INT_W+1:0] sum;
        sum = (CODE_INT_W + 2)'(code_int_i) + (CODE_INT_W + 2)'(product_i >>> (18 + int'(band_i)));
        dll_term_q <= init_i ? '0 : TERM_W'(product_i >>> (8 + int'(band_i)));
        if (init_i) begin
          code_int_new_q <= '0;
        end else if (!dll_i) begin
          code_int_new_q <= code_int_i;
        end else if (sum > (CODE_INT_W + 2)'(32'sh7fffffff)) begin
          code_int_new_q <= 32'sh7fffffff;
        end else if (sum < -(CODE_INT_W + 2)'(33'sh80000000)) begin
          code_int_new_q <= -32'sh80000000;
        end else begin
          code_int_new_q <= CODE_INT_W'(sum);
        end
      end
      if (at_cycle(cycle_i, 66)) begin
        logic signed [CODE_W-1:0] code;
        code = code_aided_q + CODE_W'(dll_term_q) + CODE_W'(code_int_new_q);
        if (code < 0) begin
          code_out_q  <= '0;
          code_frac_q <= '0;
        end else if (code >= (CODE_W'(1) <<< (FRAC_W + CODE_FRAC_W))) begin
          code_out_q  <= '1;
          code_frac_q <= '0;
        end else begin
          code_out_q  <= code[CODE_FRAC_W+:FRAC_W];
          code_frac_q <= code[CODE_FRAC_W-1:0];
        end
      end

      // The fraction below the NCO's rate goes into the code step over the next integration.
      if (at_cycle(cycle_i, 71)) begin
        logic [CODE_REM_W+3:0] phase;
        phase = (CODE_REM_W + 4)'(init_i ? '0 : code_rem_i) + (CODE_REM_W + 4)'(product_i);
        code_step_q    <= STEP_W'(phase[CODE_REM_W+3:CODE_REM_W]);
        code_rem_new_q <= phase[CODE_REM_W-1:0];
      end
    end
  end

  assign samples_o = (SAMPLES_W'(next_len_i) * SAMPLES_W'(SAMPLES_PER_MS)) << int'(band_i);

  assign step_o = step_q;
  assign freq_o = freq_out;
  assign accel_o = accel_out;
  assign carr_rate_o = carr_out_q;
  assign delta_o = delta_q;
  assign code_rate_o = code_out_q;
  assign code_frac_o = code_frac_q;
  assign code_step_o = code_step_q;
  assign code_rem_o = (init_i || dll_i) ? code_rem_new_q : code_rem_i;
  assign code_int_o = code_int_new_q;

endmodule
