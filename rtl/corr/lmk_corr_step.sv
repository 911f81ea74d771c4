// One sample of the per-sample rule: epoch test, counters, updates, taps and advance.
module lmk_corr_step
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_corr_pkg::*;
(
    input  corr_nco_t        state_i,
    input  corr_shadow_t     shadow_i,
    input  band_e            band_i,
    input  logic             active_i,       // the sample belongs to a processed block
    input  logic             rate_target_i,  // the state's epoch is the rate target
    input  logic             mode_target_i,  // the state's epoch is the mode target
    input  corr_sums_t       sums_i,
    input  corr_near_t       epoch_near_i,   // epoch counts next to the state's
    input  corr_chip_t       chip_i,         // the state's chip and its neighbours
    output corr_nco_t        mid_o,          // after the updates, before the advance
    output corr_nco_t        state_o,
    output corr_epoch_step_e epoch_step_o,
    output corr_chip_step_e  chip_step_o,
    output corr_lane_t       lane_o
);

  `include "lmk_assert.svh"

  logic [CHIP_W-1:0] len;
  assign len = code_len(band_i);

  corr_nco_t                 s_epoch;
  corr_nco_t                 s_count;
  corr_nco_t                 s_mode;
  corr_nco_t                 s_rate;
  corr_nco_t                 s_adv;
  logic                      epoch;
  logic                      started_before;
  logic                      dump_count;
  logic                      take;
  logic                      restart_count;
  logic                      mode_hit;
  logic                      rate_hit;
  logic                      short_int;
  logic                      step_neg;
  logic      [     FRAC_W:0] step_sum;
  logic                      code_back;
  logic                      code_fwd;
  logic      [   FRAC_W+1:0] hit_sum;
  logic                      hit_carry;
  logic      [     FRAC_W:0] miss_sum;
  logic      [PHASE64_W-1:0] carr_hit_mid;
  logic      [PHASE64_W-1:0] carr_hit_adv;
  logic      [PHASE64_W-1:0] carr_miss_adv;
  logic                      chip_zero;
  logic                      chip_last;
  logic      [   CHIP_W-1:0] chip_dec;
  logic      [   CHIP_W-1:0] chip_inc;
  logic                      wrap_back;
  logic                      wrap_fwd;
  logic      [   CHIP_W-1:0] rate_chip;
  logic      [   CHIP_W-1:0] rate_chip_next;
  logic                      rate_chip_last;
  logic      [  EPOCH_W-1:0] epoch_dec;
  logic      [  EPOCH_W-1:0] epoch_inc;
  logic      [  EPOCH_W-1:0] epoch_inc2;
  logic                      adv_carry;
  logic                      adv_last;
  logic      [     MS_W-1:0] ms_current;
  logic      [      TAP_W:0] offset;
  logic      [      TAP_W:0] early_sum;

  // EPOCH TEST
  always_comb begin
    s_epoch = state_i;
    epoch   = active_i && state_i.ahead;
    if (epoch) begin
      s_epoch.ahead = 1'b0;
      s_epoch.ms_in_bit = (state_i.ms_in_bit == MS_W'(MS_IN_BIT - 1)) ? '0 : state_i.ms_in_bit + 1'b1;
    end
  end

  // DUMP AND PARTIAL COUNTERS
  always_comb begin
    s_count = s_epoch;
    started_before = s_epoch.started;
    dump_count = 1'b0;
    take = 1'b0;
    restart_count = 1'b0;
    if (epoch) begin
      if (s_epoch.started) begin
        s_count.dump_cnt = s_epoch.dump_cnt - 1'b1;
        if (s_epoch.part_cnt != '0) begin
          s_count.part_cnt = s_epoch.part_cnt - 1'b1;
          if (s_epoch.part_cnt == LEN_W'(1)) begin
            take = 1'b1;
            s_count.partial_valid = 1'b1;
          end
        end
        if (s_epoch.dump_cnt == LEN_W'(1)) begin
          dump_count = 1'b1;
          restart_count = 1'b1;
        end
      end else begin
        s_count.started = 1'b1;
        restart_count   = 1'b1;
      end
      if (restart_count) begin
        s_count.dump_cnt = s_epoch.int_len;
        s_count.part_cnt = s_epoch.partial;
      end
    end
  end

  // MODE UPDATE
  assign mode_hit  = epoch && s_count.mode_pend && mode_target_i;
  assign short_int = mode_hit && started_before && !dump_count;

  always_comb begin
    s_mode = s_count;
    if (mode_hit) begin
      s_mode.int_len = shadow_i.mode.int_len;
      s_mode.spacing = shadow_i.mode.spacing;
      s_mode.partial = shadow_i.mode.partial;
      s_mode.wipe = shadow_i.mode.wipe;
      s_mode.profile = shadow_i.mode.profile;
      if (shadow_i.mode.align) begin
        s_mode.ms_in_bit = shadow_i.mode.ms_in_bit;
      end
      s_mode.dump_cnt = shadow_i.mode.int_len;
      s_mode.part_cnt = shadow_i.mode.partial;
      s_mode.mode_applied = shadow_i.mode_req;
      s_mode.mode_pend = 1'b0;
    end
    if (dump_count || short_int) begin
      s_mode.first   = 1'b0;
      s_mode.invalid = 1'b0;
    end
    if (restart_count || mode_hit) begin
      s_mode.partial_valid = 1'b0;
    end
  end

  // RATE UPDATE
  // The code and carrier sums of an update and of the advance after it come in formed from the
  // slot's state, and the update decision only selects among them.
  assign rate_hit = epoch && s_mode.rate_pend && rate_target_i;

  // Code fraction
  assign step_neg = shadow_i.rate_b.code_step[STEP_W-1];
  assign step_sum = sums_i.step_sum;
  assign code_back = step_neg && !step_sum[FRAC_W];
  assign code_fwd = !step_neg && step_sum[FRAC_W];
  assign hit_sum = sums_i.hit_sum;
  assign hit_carry = step_sum[FRAC_W] ? hit_sum[FRAC_W+1] : hit_sum[FRAC_W];
  assign miss_sum = sums_i.miss_sum;

  // Carrier phase
  assign carr_hit_mid = sums_i.carr.carr_hit_mid;
  assign carr_hit_adv = sums_i.carr.carr_hit_adv;
  assign carr_miss_adv = sums_i.carr.carr_miss_adv;

  // Chip candidates
  assign chip_zero = chip_i.zero;
  assign chip_last = chip_i.last;
  assign chip_dec = chip_i.dec;
  assign chip_inc = chip_i.inc;
  assign wrap_back = code_back && chip_zero;
  assign wrap_fwd = code_fwd && chip_last;
  assign rate_chip = code_back ? chip_dec : code_fwd ? chip_inc : s_mode.chip;
  assign rate_chip_next = code_back ? chip_i.dec_next : code_fwd ? chip_i.inc_next : chip_i.next;
  assign rate_chip_last = code_back ? chip_zero
                        : code_fwd ? (chip_last ? (len == CHIP_W'(1)) : chip_i.last2)
                        : chip_last;

  // Epoch candidates
  assign epoch_dec = epoch_near_i.dec;
  assign epoch_inc = epoch_near_i.inc;
  assign epoch_inc2 = epoch_near_i.inc2;

  always_comb begin
    s_rate = s_mode;
    if (rate_hit) begin
      s_rate.carr_rate = shadow_i.rate_a.carr_rate;
      s_rate.code_rate = shadow_i.rate_a.code_rate;
      s_rate.carr_phase = carr_hit_mid;
      s_rate.code_frac = step_sum[FRAC_W-1:0];
      s_rate.chip = rate_chip;
      if (code_back) begin
        s_rate.wpos = s_mode.wpos - 1'b1;
      end else if (code_fwd) begin
        s_rate.wpos = s_mode.wpos + 1'b1;
      end
      if (wrap_back) begin
        s_rate.epoch  = epoch_dec;
        s_rate.ahead  = 1'b0;
        s_rate.behind = !s_mode.ahead;
      end else if (wrap_fwd) begin
        s_rate.epoch  = epoch_inc;
        s_rate.behind = 1'b0;
        s_rate.ahead  = !s_mode.behind;
      end
      s_rate.rate_applied = shadow_i.rate_req;
      s_rate.rate_pend = 1'b0;
    end
  end

  assign mid_o = s_rate;

  // TAPS AND CARRIER INDEX
  assign ms_current = !s_rate.behind ? s_rate.ms_in_bit
                    : (s_rate.ms_in_bit == '0) ? MS_W'(MS_IN_BIT - 1) : s_rate.ms_in_bit - 1'b1;
  assign offset = (s_rate.spacing == '0) ? (TAP_W + 1)'(8) : (TAP_W + 1)'(s_rate.spacing);
  assign early_sum = (TAP_W + 1)'(s_rate.code_frac[FRAC_W-1-:3]) + offset;

  always_comb begin
    lane_o = '0;
    lane_o.epoch = epoch;
    lane_o.dump = dump_count || short_int;
    lane_o.short_int = short_int;
    lane_o.restart = restart_count || mode_hit;
    lane_o.take_partial = take;
    lane_o.integrate = active_i && s_rate.started;
    lane_o.negate = (band_i == BAND_GLO) && s_rate.wipe && (ms_current >= MS_W'(10));
    lane_o.carr_index = s_rate.carr_phase[FRAC_W-1-:CARR_INDEX_W];
    lane_o.tap_p = s_rate.wpos[TAP_W-1:0];
    lane_o.tap_e = s_rate.wpos[TAP_W-1:0] + TAP_W'(early_sum[TAP_W-1]);
    lane_o.tap_l = s_rate.wpos[TAP_W-1:0]
                 - TAP_W'((TAP_W + 1)'(s_rate.code_frac[FRAC_W-1-:3]) < offset);
    lane_o.rate_hit = rate_hit;
    lane_o.mode_hit = mode_hit;
    lane_o.epoch_raised = s_count.epoch;
    lane_o.ms_in_bit = s_epoch.ms_in_bit;
    lane_o.flags.first = s_count.first;
    lane_o.flags.invalid = s_count.invalid;
    lane_o.flags.short_int = short_int;
    lane_o.flags.partial_valid = s_count.partial_valid;
    lane_o.int_len = s_count.int_len;
    lane_o.profile = s_count.profile;
  end

  // ADVANCE
  assign adv_carry = rate_hit ? hit_carry : miss_sum[FRAC_W];
  assign adv_last  = rate_hit ? rate_chip_last : chip_last;

  always_comb begin
    s_adv = s_rate;
    if (active_i) begin
      s_adv.carr_phase = rate_hit ? carr_hit_adv : carr_miss_adv;
      s_adv.code_frac  = rate_hit ? hit_sum[FRAC_W-1:0] : miss_sum[FRAC_W-1:0];
      if (adv_carry) begin
        s_adv.wpos = s_rate.wpos + 1'b1;
        if (adv_last) begin
          s_adv.chip   = '0;
          s_adv.behind = 1'b0;
          s_adv.ahead  = !s_rate.behind;
          if (rate_hit && wrap_back) begin
            s_adv.epoch = s_mode.epoch;
          end else if (rate_hit && wrap_fwd) begin
            s_adv.epoch = epoch_inc2;
          end else begin
            s_adv.epoch = epoch_inc;
          end
        end else begin
          s_adv.chip = rate_hit ? rate_chip_next : chip_i.next;
        end
      end
    end
  end

  assign state_o = s_adv;

  // Chip after the sample against the chip before, modulo the code length
  always_comb begin
    chip_step_o = CHIP_SAME;
    if (rate_hit && code_back) begin
      chip_step_o = (active_i && adv_carry) ? CHIP_SAME : CHIP_DEC;
    end else if (rate_hit && code_fwd) begin
      chip_step_o = (active_i && adv_carry) ? CHIP_INC2 : CHIP_INC;
    end else if (active_i && adv_carry) begin
      chip_step_o = CHIP_INC;
    end
  end

  always_comb begin
    epoch_step_o = EPOCH_SAME;
    if (active_i && adv_carry && adv_last) begin
      if (rate_hit && wrap_back) begin
        epoch_step_o = EPOCH_SAME;
      end else if (rate_hit && wrap_fwd) begin
        epoch_step_o = EPOCH_INC2;
      end else begin
        epoch_step_o = EPOCH_INC;
      end
    end else if (rate_hit && wrap_back) begin
      epoch_step_o = EPOCH_DEC;
    end else if (rate_hit && wrap_fwd) begin
      epoch_step_o = EPOCH_INC;
    end
  end

endmodule
