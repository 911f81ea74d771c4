// Aiding of one dump: the record extrapolated to the target sample and the bumpless frequency integrator.
module lmk_loop_aid
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          active_i,       // a dump is in progress
    input  logic        [JOB_CYCLE_W-1:0] cycle_i,
    input  logic signed [     PROD_W-1:0] product_i,
    input  logic        [  AID_TAG_W-1:0] sample_time_i,  // the dump's
    input  logic        [      LEN_W-1:0] next_len_i,
    input  band_e                         band_i,
    input  logic        [     FRAC_W-1:0] carr_rate_i,
    input  logic                          aid_dump_i,     // the dump computes aid
    input  logic                          init_i,         // the dump initializes the slot
    input  logic                          from_clone_i,
    input  logic                          enable_i,       // ENABLE and record as the dump read them
    input  logic                          valid_i,
    input  aid_record_t                   record_i,
    input  logic        [           15:0] max_age_i,      // ms
    input  logic signed [    INTEG_W-1:0] freq_i,         // F, LA and AF of the slot's state
    input  logic signed [     FRAC_W-1:0] aid_last_i,
    input  logic                          aid_applied_i,
    output logic signed [      MUL_W-1:0] age_o,          // multiplier operand on cycle 9
    output logic signed [      MUL_W-1:0] scaled_age_o,   // multiplier operands on cycle 16
    output logic signed [      MUL_W-1:0] rate_o,
    output logic                          fresh_o,
    output logic signed [     FRAC_W-1:0] aid_o,
    output logic signed [    INTEG_W-1:0] freq_o          // F after the aiding rules, from cycle 26
);

  `include "lmk_assert.svh"

  localparam int unsigned OFFSET_W = 20;  // 40,000 int_len
  localparam int unsigned LOW_W = AID_TAG_W / 2;
  localparam int unsigned HIGH_W = AID_TAG_W - LOW_W;
  localparam int unsigned SUM_W = AID_TERM_W + 1;
  localparam int unsigned WIDE_W = INTEG_W + 2;
  localparam int unsigned HALF_W = INTEG_W / 2;
  localparam int unsigned LIMIT_W = 27;  // MAX_AGE << 10

  logic        [  OFFSET_W-1:0] offset_q;
  logic        [       LOW_W:0] target_low_q;  // low half with its carry
  logic        [ AID_TAG_W-1:0] target_q;  // t
  logic        [       LOW_W:0] age_low_q;  // low half with its borrow
  logic        [ AID_TAG_W-1:0] age_q;
  logic signed [    FRAC_W-1:0] age_sat_q;  // sat_32(age)
  logic signed [ AID_AGE_W-1:0] scaled_q;  // q
  logic                         fresh_q;
  logic signed [AID_TERM_W-1:0] term_q;
  logic signed [     SUM_W-1:0] sum_q;
  logic signed [    FRAC_W-1:0] aid_q;
  logic signed [    WIDE_W-1:0] base_q;  // F as the dump reads it
  logic signed [    WIDE_W-1:0] change_q;  // what the integrator takes
  logic        [      HALF_W:0] freq_low_q;
  logic signed [   INTEG_W-1:0] freq_q;

  function automatic logic signed [FRAC_W-1:0] saturate_rate(
      input logic signed [AID_TAG_W-1:0] value);
    if (value > AID_TAG_W'(32'sh7fffffff)) begin
      return 32'sh7fffffff;
    end else if (value < -AID_TAG_W'(33'sh80000000)) begin
      return -32'sh80000000;
    end
    return FRAC_W'(value);
  endfunction

  // TARGET SAMPLE AND AGE
  logic                      applied_before;
  logic signed [LIMIT_W-1:0] limit;
  logic        [ HIGH_W-1:0] target_high;

  assign applied_before = aid_applied_i && !(init_i && !from_clone_i);
  assign limit = LIMIT_W'({max_age_i, 10'd0});
  assign target_high = sample_time_i[AID_TAG_W-1:LOW_W] + HIGH_W'(target_low_q[LOW_W]);

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (at_cycle(cycle_i, 2)) begin
        offset_q <= OFFSET_W'(next_len_i) * OFFSET_W'(SAMPLES_PER_MS_IN);
      end
      if (at_cycle(cycle_i, 3)) begin
        target_low_q <= (LOW_W + 1)'(sample_time_i[LOW_W-1:0]) + (LOW_W + 1)'(offset_q);
      end
      if (at_cycle(cycle_i, 4)) target_q <= {target_high, target_low_q[LOW_W-1:0]};
      if (at_cycle(cycle_i, 5)) begin
        age_low_q <= (LOW_W + 1)'(target_q[LOW_W-1:0]) - (LOW_W + 1)'(record_i.tag[LOW_W-1:0]);
      end
      if (at_cycle(cycle_i, 6)) begin
        age_q <= {
          target_q[AID_TAG_W-1:LOW_W] - record_i.tag[AID_TAG_W-1:LOW_W] - HIGH_W'(age_low_q[LOW_W]),
          age_low_q[LOW_W-1:0]
        };
      end
      if (at_cycle(cycle_i, 7)) age_sat_q <= saturate_rate($signed(age_q));

      // FRESHNESS
      if (at_cycle(cycle_i, 13)) scaled_q <= AID_AGE_W'(product_i >>> 20);
      if (at_cycle(cycle_i, 14)) begin
        fresh_q <= aid_dump_i && enable_i && valid_i && (LIMIT_W'(scaled_q) <= limit)
                 && (LIMIT_W'(scaled_q) >= -limit);
      end

      // EXTRAPOLATION
      if (at_cycle(cycle_i, 20)) term_q <= AID_TERM_W'(product_i >>> 18);
      if (at_cycle(cycle_i, 21)) sum_q <= SUM_W'(record_i.freq) + SUM_W'(term_q);
      if (at_cycle(cycle_i, 22)) begin
        if (!fresh_q) begin
          aid_q <= '0;
        end else if (sum_q > SUM_W'(32'sh7fffffff)) begin
          aid_q <= 32'sh7fffffff;
        end else if (sum_q < -SUM_W'(33'sh80000000)) begin
          aid_q <= -32'sh80000000;
        end else begin
          aid_q <= FRAC_W'(sum_q);
        end
      end

      // BUMPLESS INTEGRATOR
      if (at_cycle(cycle_i, 23)) begin
        if (init_i && !from_clone_i) begin
          base_q <= WIDE_W'($signed(carr_rate_i)) <<< (16 + int'(band_i));
        end else begin
          base_q <= WIDE_W'(freq_i);
        end
        if (fresh_q && !applied_before) begin
          change_q <= -(WIDE_W'(aid_q) <<< (16 + int'(band_i)));
        end else if (!fresh_q && applied_before) begin
          change_q <= WIDE_W'(aid_last_i) <<< (16 + int'(band_i));
        end else begin
          change_q <= '0;
        end
      end
      if (at_cycle(cycle_i, 24)) begin
        freq_low_q <= (HALF_W + 1)'(base_q[HALF_W-1:0]) + (HALF_W + 1)'(change_q[HALF_W-1:0]);
      end
      if (at_cycle(cycle_i, 25)) begin
        logic signed [WIDE_W-1:0] sum;
        sum[WIDE_W-1:HALF_W] = base_q[WIDE_W-1:HALF_W] + change_q[WIDE_W-1:HALF_W]
                             + (WIDE_W - HALF_W)'(freq_low_q[HALF_W]);
        sum[HALF_W-1:0] = freq_low_q[HALF_W-1:0];
        freq_q <= saturate_integ(sum);
      end
    end
  end

  assign age_o = MUL_W'(age_sat_q);
  assign scaled_age_o = MUL_W'(scaled_q);
  assign rate_o = MUL_W'(record_i.rate);
  assign fresh_o = fresh_q;
  assign aid_o = aid_q;
  assign freq_o = freq_q;

  // ASSERTIONS
  `LMK_ASSERT(AidZeroWhenStale, active_i && at_cycle(cycle_i, 23) && !fresh_q |-> aid_q == '0,
              clk_i, rst_ni)
  `LMK_ASSERT(AgeFits, active_i && at_cycle(cycle_i, 14
                       ) |-> (scaled_q <= 27'sd54976511) && (scaled_q >= -27'sd54976512), clk_i,
              rst_ni)

endmodule
