// Dump and measurement latch staging of the served slot.
module lmk_corr_stage
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_corr_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              at_status_i,    // a status record is staged
    input  logic                              at_dump_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_load_t                         act_i,          // slot, generation, epoch, param
    input  corr_nco_t      [             1:0] mid_i,
    input  corr_lane_t     [             1:0] lane_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              processing_i,
    input  logic           [       CYC_W-1:0] pair_cycles_i,  // carrier cycles at the pair's start
    input  logic           [      PAIR_W-1:0] pair_index_i,
    input  corr_op_e                          op_i,
    input  status_code_e                      status_i,
    input  logic           [      TIME_W-1:0] block_time_i,
    input  logic                              tic_hit_i,
    input  logic           [SAMPLE_INDEX_W-1:0] tic_index_i,
    input  logic           [            15:0] tic_number_i,
    input  logic                              acc_take_i,     // totals of the epoch sample
    input  epl_t                              acc_total_i,
    input  epl_t                              acc_partial_i,
    output dump_t                             dump_o,
    input  logic                              dump_ready_i,
    output latch_t                            latch_o,
    input  logic                              latch_ready_i
);

  `include "lmk_assert.svh"

  band_e band;
  assign band = act_i.ctx.param.band;

  // DUMP STAGING
  dump_t                           stage_q;
  dump_t                           dump_q;
  logic                            dump_lane;
  logic                            dump_now;
  /* verilator lint_off UNUSEDSIGNAL */
  corr_nco_t                       dump_mid;
  corr_lane_t                      dump_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [SAMPLE_INDEX_W-1:0] dump_index;
  logic       [        TIME_W-1:0] dump_offset;
  logic                            status_now;

  assign dump_now = processing_i && (lane_i[0].dump || lane_i[1].dump);
  assign dump_lane = lane_i[1].dump;
  assign dump_mid = mid_i[dump_lane];
  assign dump_info = lane_i[dump_lane];
  assign dump_index = {pair_index_i, dump_lane};
  assign dump_offset = (band == BAND_GLO) ? TIME_W'({dump_index, 1'b0})
                                          : TIME_W'({dump_index, 2'b00});
  assign status_now = at_status_i && (op_i == OP_STATUS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      dump_q  <= '0;
    end else begin
      if (dump_now) begin
        stage_q.valid <= 1'b1;
        stage_q.kind <= DUMP_KIND_DUMP;
        stage_q.status <= STATUS_NONE;
        stage_q.slot <= act_i.slot;
        stage_q.generation <= act_i.generation;
        stage_q.band <= band;
        // The offset is ORed in, as the block time has its low bits clear
        stage_q.sample_time <= block_time_i | dump_offset;
        stage_q.epoch <= dump_info.epoch_raised;
        stage_q.int_len <= dump_info.int_len;
        stage_q.profile <= dump_info.profile;
        stage_q.rate_applied <= dump_mid.rate_applied;
        stage_q.mode_applied <= dump_mid.mode_applied;
        stage_q.carr_rate <= dump_mid.carr_rate;
        stage_q.code_rate <= dump_mid.code_rate;
        stage_q.flags <= dump_info.flags;
        stage_q.setting.rate_hw <= act_i.ctx.param.rate_hw;
        stage_q.setting.mode_hw <= act_i.ctx.param.mode_hw;
        stage_q.setting.fdma <= act_i.ctx.param.fdma;
        stage_q.setting.ms_in_bit <= dump_info.ms_in_bit;
        stage_q.setting.int_len <= dump_mid.int_len;
        stage_q.setting.spacing <= dump_mid.spacing;
        stage_q.setting.partial <= dump_mid.partial;
        stage_q.setting.wipe <= dump_mid.wipe;
        stage_q.setting.profile <= dump_mid.profile;
      end else if (status_now) begin
        stage_q <= '0;
        stage_q.valid <= 1'b1;
        stage_q.kind <= DUMP_KIND_STATUS;
        stage_q.status <= status_i;
        stage_q.slot <= act_i.slot;
        stage_q.generation <= act_i.generation;
        stage_q.band <= band;
        stage_q.sample_time <= block_time_i;
        stage_q.epoch <= act_i.ctx.code.epoch;
      end else if (at_dump_i) begin
        stage_q.valid <= 1'b0;
      end
      if (acc_take_i) begin
        stage_q.total   <= acc_total_i;
        stage_q.partial <= stage_q.flags.partial_valid ? acc_partial_i : '0;
      end

      if (at_dump_i && stage_q.valid) begin
        dump_q <= stage_q;
      end else if (dump_ready_i) begin
        dump_q.valid <= 1'b0;
      end
    end
  end

  assign dump_o = dump_q;

  // MEASUREMENT LATCH
  // The state of the latch sample is registered first and formatted a cycle later, to keep the
  // lane selection and the ms-in-bit correction off the NCO step.
  logic      latch_now;
  logic      latch_lane;
  logic      latch_mid_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  corr_nco_t latch_mid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  latch_t    latch_q;
  logic [CYC_W-1:0] latch_cycles_q;

  assign latch_now  = processing_i && tic_hit_i && (pair_index_i == tic_index_i[SAMPLE_INDEX_W-1:1]);
  assign latch_lane = tic_index_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_mid_valid_q <= 1'b0;
      latch_mid_q <= '0;
      latch_cycles_q <= '0;
    end else begin
      latch_mid_valid_q <= latch_now;
      if (latch_now) begin
        latch_mid_q <= mid_i[latch_lane];
        latch_cycles_q <= pair_cycles_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q <= '0;
    end else if (latch_mid_valid_q) begin
      latch_q.valid <= 1'b1;
      latch_q.slot <= act_i.slot;
      latch_q.generation <= act_i.generation;
      latch_q.band <= band;
      latch_q.tic_number <= tic_number_i;
      latch_q.epoch <= latch_mid_q.epoch;
      latch_q.chip <= latch_mid_q.chip;
      latch_q.code_frac <= latch_mid_q.code_frac;
      latch_q.ms_in_bit <= !latch_mid_q.behind ? latch_mid_q.ms_in_bit
                         : (latch_mid_q.ms_in_bit == '0) ? MS_W'(MS_IN_BIT - 1)
                         : latch_mid_q.ms_in_bit - 1'b1;
      // The lane phase counts its cycles from the pair's start
      latch_q.carr_cycles <= add_small(latch_cycles_q, 4'($signed(
          latch_mid_q.carr_phase[FRAC_W+2:FRAC_W])));
      latch_q.carr_frac <= latch_mid_q.carr_phase[FRAC_W-1:0];
      latch_q.carr_rate <= latch_mid_q.carr_rate;
      latch_q.code_rate <= latch_mid_q.code_rate;
    end else if (latch_ready_i) begin
      latch_q.valid <= 1'b0;
    end
  end

  assign latch_o = latch_q;

  // ASSERTIONS
  `LMK_ASSERT_KNOWN(dump_valid_known, dump_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(latch_valid_known, latch_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(dump_handshake, dump_o.valid, dump_ready_i, dump_o, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(latch_handshake, latch_o.valid, latch_ready_i, latch_o, clk_i, rst_ni)
  `LMK_ASSERT(dump_holding_free, (at_dump_i && stage_q.valid) |-> !dump_q.valid, clk_i, rst_ni)
  `LMK_ASSERT(dump_once_per_block, dump_now |-> !stage_q.valid, clk_i, rst_ni)
  `LMK_ASSERT(latch_holding_free, latch_mid_valid_q |-> !latch_q.valid, clk_i, rst_ni)
  `LMK_ASSERT(
      dump_offset_clear,
      dump_now |-> ((band == BAND_GLO) ? (block_time_i[6:0] == '0) : (block_time_i[7:0] == '0)),
      clk_i, rst_ni)
  `LMK_COVER(cover_latch, latch_now, clk_i, rst_ni)

endmodule
