// Carrier filters, carrier aiding and the code rate of one dump.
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
    input  logic                          run_i,          // the filters update
    input  band_e                         band_i,
    input  logic        [     FRAC_W-1:0] carr_rate_i,    // the dump's rates
    input  logic        [     FRAC_W-1:0] code_rate_i,
    input  logic signed [    INTEG_W-1:0] freq_i,         // the slot's state
    input  logic signed [    INTEG_W-1:0] accel_i,
    input  logic signed [     FRAC_W-1:0] carr_ref_i,
    input  logic        [     FRAC_W-1:0] code_ref_i,
    output logic signed [     STEP_W-1:0] step_o,
    output logic signed [    INTEG_W-1:0] freq_o,
    output logic signed [    INTEG_W-1:0] accel_o,
    output logic signed [     FRAC_W-1:0] carr_rate_o,
    output logic signed [       FRAC_W:0] delta_o,        // multiplier operand on cycle 41
    output logic        [     FRAC_W-1:0] code_rate_o
);

  logic signed [ STEP_W-1:0] step_q;
  logic signed [INTEG_W-1:0] t2_q;
  logic signed [INTEG_W-1:0] t3_q;
  logic signed [INTEG_W-1:0] g1_q;
  logic signed [INTEG_W-1:0] g2_q;
  logic signed [INTEG_W-1:0] accel_new_q;
  logic signed [INTEG_W-1:0] freq_new_q;
  logic signed [ FRAC_W-1:0] carr_out_q;
  logic signed [   FRAC_W:0] delta_q;
  logic signed [ FRAC_W-1:0] aid_term_q;
  logic signed [ FRAC_W-1:0] dll_term_q;
  logic        [ FRAC_W-1:0] code_out_q;
  logic signed [INTEG_W-1:0] freq_out;
  logic signed [INTEG_W-1:0] accel_out;

  function automatic logic signed [INTEG_W-1:0] scaled_term(input logic signed [PROD_W-1:0] value);
    return INTEG_W'(value >>> 16);
  endfunction

  always_comb begin
    if (init_i) begin
      freq_out  = from_clone_i ? freq_i : INTEG_W'($signed(carr_rate_i)) <<< (16 + int'(band_i));
      accel_out = from_clone_i ? accel_i : '0;
    end else if (run_i) begin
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
      if (at_cycle(cycle_i, 29)) t2_q <= scaled_term(product_i);
      if (at_cycle(cycle_i, 30)) t3_q <= third_order_i ? scaled_term(product_i) : '0;
      if (at_cycle(cycle_i, 35)) g1_q <= fll_i ? scaled_term(product_i) : '0;
      if (at_cycle(cycle_i, 36)) g2_q <= fll_i ? scaled_term(product_i) : '0;
      if (at_cycle(cycle_i, 37)) begin
        accel_new_q <=
            saturate_integ((INTEG_W + 2)'(accel_i) + (INTEG_W + 2)'(t3_q) + (INTEG_W + 2)'(g2_q));
      end
      if (at_cycle(cycle_i, 38)) begin
        freq_new_q <= saturate_integ((INTEG_W + 2)'(freq_i) + (INTEG_W + 2)'(t2_q)
                                     + (INTEG_W + 2)'(g1_q) + (INTEG_W + 2)'(accel_new_q));
      end
      if (at_cycle(cycle_i, 39)) begin
        logic signed [INTEG_W-1:0] rate;
        rate = freq_out >>> (16 + int'(band_i));
        if (rate > INTEG_W'(32'sh7fffffff)) begin
          carr_out_q <= 32'sh7fffffff;
        end else if (rate < INTEG_W'(-33'sh80000000)) begin
          carr_out_q <= -32'sh80000000;
        end else begin
          carr_out_q <= FRAC_W'(rate);
        end
      end
      if (at_cycle(cycle_i, 40)) begin
        delta_q <= (FRAC_W + 1)'(carr_out_q) -
            (FRAC_W + 1)'($signed(init_i ? carr_rate_i : carr_ref_i));
      end
      if (at_cycle(cycle_i, 45)) aid_term_q <= FRAC_W'(product_i >>> 40);
      if (at_cycle(cycle_i, 65)) begin
        dll_term_q <= init_i ? '0 : FRAC_W'(product_i >>> (24 + int'(band_i)));
      end
      if (at_cycle(cycle_i, 66)) begin
        logic signed [FRAC_W+2:0] code;
        code = (FRAC_W + 3)'({1'b0, init_i ? code_rate_i : code_ref_i})
             + (FRAC_W + 3)'(aid_term_q) + (FRAC_W + 3)'(dll_term_q);
        if (code < 0) begin
          code_out_q <= '0;
        end else if (code > (FRAC_W + 3)'(33'h0ffffffff)) begin
          code_out_q <= '1;
        end else begin
          code_out_q <= FRAC_W'(code);
        end
      end
    end
  end

  assign step_o = step_q;
  assign freq_o = freq_out;
  assign accel_o = accel_out;
  assign carr_rate_o = carr_out_q;
  assign delta_o = delta_q;
  assign code_rate_o = code_out_q;

endmodule
