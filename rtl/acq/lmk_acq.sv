// Code and Doppler search over the snapshot memory.
module lmk_acq
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_acq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  acq_cfg_t                       cfg_i,
    input  snap_cfg_t                      snap_cfg_i,
    input  snap_status_t                   snap_status_i,
    output acq_status_t                    status_o,
    output logic                           done_o,
    output logic                           busy_o,
    input  logic                           snap_busy_i,
    output logic                           rd_req_o,
    output logic         [SNAP_ADDR_W-1:0] rd_addr_o,
    input  logic         [           63:0] rd_data_i,
    output cgen_req_t                      cgen_req_o,
    input  logic                           cgen_gnt_i,
    input  cgen_rsp_t                      cgen_rsp_i,
    output rec_t                           rec_o,
    output logic                           rec_valid_o,
    input  logic                           rec_ready_i
);

  `include "lmk_assert.svh"

  localparam int unsigned SETUP_STEPS = BIN_W;
  localparam int unsigned SETUP_W = $clog2(SETUP_STEPS + 1);
  localparam int unsigned REDUCE_STEPS = 5;
  localparam int unsigned BASE_W = 14;  // 64 lag_first
  localparam int unsigned PASS_LEN_W = CMN_W + 1;

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_SETUP  = 3'd1,
    STATE_RUN    = 3'd2,
    STATE_RECORD = 3'd3
  } state_e;

  // START CHECK
  // The settings are registered with the start pulse, together with the product of the coherent
  // length and the noncoherent count, and the start is decided in the next cycle. The settings
  // and the setup registers are taken by any start decided while the unit is idle, which keeps
  // the outcome off their enables, and they are used only after an accepted start.
  typedef struct packed {
    acq_cfg_t                 cfg;
    logic signed [FDMA_W-1:0] fdma;
    logic                     snap_band;
    logic                     snap_half;
    logic [16:0]              snap_length;
    logic [REC_TIME_W-1:0]    start_sample;
  } request_t;

  logic                      start_q;
  logic                      snap_start_q;
  request_t                  request_q;
  logic     [      CM_W-1:0] cm_q;
  logic     [     CMN_W-1:0] cmn;
  logic     [PASS_LEN_W-1:0] pass_len;
  logic                      rate_ok;
  logic                      window_ok;
  logic                      accept;
  logic                      reject;
  logic                      take_settings;
  state_e                    state_q;
  logic                      busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      snap_start_q <= 1'b0;
      request_q <= '0;
      cm_q <= '0;
    end else begin
      start_q <= cfg_i.start;
      snap_start_q <= snap_cfg_i.start;
      if (cfg_i.start) begin
        request_q.cfg <= cfg_i;
        request_q.fdma <= snap_cfg_i.fdma;
        request_q.snap_band <= snap_cfg_i.band;
        request_q.snap_half <= snap_cfg_i.half;
        request_q.snap_length <= snap_cfg_i.length;
        request_q.start_sample <= snap_status_i.start_sample[REC_TIME_W-1:0];
        cm_q <= CM_W'(cfg_i.coherent) * CM_W'(cfg_i.noncoherent);
      end
    end
  end

  assign cmn = request_q.cfg.band == BAND_GLO ? (CMN_W'(cm_q) << 9) - CMN_W'(cm_q)
                                              : (CMN_W'(cm_q) << 10) - CMN_W'(cm_q);
  assign pass_len = {cmn, 1'b0};
  assign rate_ok = request_q.cfg.band == band_e'(request_q.snap_band)
                && (request_q.cfg.band == BAND_GLO) == request_q.snap_half;
  assign window_ok = request_q.cfg.coherent != '0
                  && request_q.cfg.coherent <= 4'(COHERENT_MAX)
                  && request_q.cfg.noncoherent != '0 && request_q.cfg.lag_count != '0
                  && request_q.cfg.bin_count != '0
                  && pass_len <= PASS_LEN_W'(request_q.snap_length) && rate_ok;
  // A search needs a capture that ran to its end, so memory never written since reset or left
  // short by lost blocks is never searched.
  assign accept = start_q && window_ok && !busy_q && !snap_busy_i && !snap_start_q
               && !snap_cfg_i.start && snap_status_i.complete;
  assign reject = start_q && !accept;
  assign take_settings = start_q && state_q == STATE_IDLE;

  // SEARCH SETTINGS
  acq_cfg_t                      cfg_q;
  logic     [    REC_TIME_W-1:0] start_sample_q;
  logic     [              15:0] aux_q;  // PRN or signed GLONASS channel of the record
  logic     [        CHIP_W-1:0] code_len_q;
  logic     [WINDOW_COUNT_W-1:0] windows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      start_sample_q <= '0;
      aux_q <= '0;
      code_len_q <= CHIP_W'(GPS_CODE_LEN);
      windows_q <= '0;
    end else if (take_settings) begin
      cfg_q <= request_q.cfg;
      start_sample_q <= request_q.start_sample;
      if (request_q.cfg.band == BAND_GLO) begin
        aux_q <= 16'($signed(request_q.fdma));
      end else begin
        aux_q <= 16'(request_q.cfg.prn);
      end
      code_len_q <= code_length(request_q.cfg.band);
      windows_q  <= WINDOW_COUNT_W'((cmn + CMN_W'(CODE_WIN - 1)) >> 4);
    end
  end

  // SETUP
  // The group's chip base 64 lag_first mod N is reduced by five conditional subtractions, and
  // the rate of the first bin is formed by shift and add over the 16 bits of the signed bin,
  // whose top bit is subtracted.
  logic [SETUP_W-1:0] setup_step_q;
  logic               setup_q;
  logic               clear_q;
  logic [ BASE_W-1:0] base_q;
  logic [ BASE_W-1:0] reduce_q;
  logic [       31:0] rate_q;
  logic [       31:0] addend_q;
  logic [  BIN_W-1:0] multiplier_q;
  logic               negate_q;
  logic               code_start;
  logic               code_ready;
  logic               feed_start;
  logic               setup_done;

  assign code_start = setup_q && setup_step_q == SETUP_W'(REDUCE_STEPS);
  assign setup_done = setup_q && setup_step_q == SETUP_W'(SETUP_STEPS);
  assign feed_start = setup_done && code_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
      clear_q <= 1'b0;
      setup_step_q <= '0;
      base_q <= '0;
      reduce_q <= '0;
      rate_q <= '0;
      addend_q <= '0;
      multiplier_q <= '0;
      negate_q <= 1'b0;
    end else begin
      clear_q <= accept;
      if (accept) begin
        setup_q <= 1'b1;
      end
      if (take_settings) begin
        setup_step_q <= '0;
        base_q <= BASE_W'({request_q.cfg.lag_first, 6'd0});
        reduce_q <= BASE_W'(code_length(request_q.cfg.band)) << (REDUCE_STEPS - 1);
        rate_q <= '0;
        addend_q <= request_q.cfg.bin_spacing;
        multiplier_q <= request_q.cfg.bin_first;
        negate_q <= 1'b0;
      end else if (feed_start) begin
        setup_q <= 1'b0;
      end else if (setup_q && !setup_done) begin
        setup_step_q <= setup_step_q + SETUP_W'(1);
        if (setup_step_q < SETUP_W'(REDUCE_STEPS) && base_q >= reduce_q) begin
          base_q <= base_q - reduce_q;
        end
        reduce_q <= reduce_q >> 1;
        if (multiplier_q[0]) begin
          rate_q <= add_select(rate_q, addend_q ^ {32{negate_q}}, negate_q) [31:0];
        end
        addend_q <= addend_q << 1;
        multiplier_q <= multiplier_q >> 1;
        negate_q <= setup_step_q == SETUP_W'(SETUP_STEPS - 2);
      end
    end
  end

  // SAMPLE FEED
  logic                    feed_active;
  logic                    load;
  logic                    valid;
  logic signed [ROT_W-1:0] x_i;
  logic signed [ROT_W-1:0] x_q;
  logic signed [ROT_W-1:0] neg_x_i;
  logic signed [ROT_W-1:0] neg_x_q;
  acq_tag_t                tag;

  lmk_acq_feed u_feed (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(feed_start),
      .ms_len_i({code_len_q, 1'b0}),
      .coherent_i(cfg_q.coherent),
      .noncoherent_i(cfg_q.noncoherent),
      .lag_first_i(cfg_q.lag_first),
      .lag_count_i(cfg_q.lag_count),
      .bin_first_i(cfg_q.bin_first),
      .bin_count_i(cfg_q.bin_count),
      .spacing_i(cfg_q.bin_spacing),
      .rate_first_i(rate_q),
      .active_o(feed_active),
      .rd_req_o(rd_req_o),
      .rd_addr_o(rd_addr_o),
      .rd_data_i(rd_data_i),
      .load_o(load),
      .valid_o(valid),
      .x_i_o(x_i),
      .x_q_o(x_q),
      .neg_x_i_o(neg_x_i),
      .neg_x_q_o(neg_x_q),
      .tag_o(tag)
  );

  // REPLICA
  logic [LAGS-1:0] replica;

  lmk_acq_code u_code (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(code_start),
      .band_i(cfg_q.band),
      .prn_i(cfg_q.prn),
      .length_i(code_len_q),
      .base_i(CHIP_W'(base_q)),
      .windows_i(windows_q),
      .lag_count_i(cfg_q.lag_count),
      .bin_count_i(cfg_q.bin_count),
      .ready_o(code_ready),
      .load_i(load),
      .step_i(valid),
      .pass_end_i(tag.pass_end),
      .final_i(tag.final_sample),
      .replica_o(replica),
      .cgen_req_o(cgen_req_o),
      .cgen_gnt_i(cgen_gnt_i),
      .cgen_rsp_i(cgen_rsp_i)
  );

  // CORRELATOR ARRAY
  logic                     shift;
  logic signed [CORR_W-1:0] head_i;
  logic signed [CORR_W-1:0] head_q;

  lmk_acq_array u_array (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_q),
      .valid_i(valid),
      .dump_i(tag.period_end),
      .x_i_i(x_i),
      .x_q_i(x_q),
      .neg_x_i_i(neg_x_i),
      .neg_x_q_i(neg_x_q),
      .replica_i(replica),
      .shift_i(shift),
      .head_i_o(head_i),
      .head_q_o(head_q)
  );

  // POWER AND RESULTS
  acq_entry_t [ACQ_PEAKS-1:0] peak;
  logic       [         31:0] noise_sum;
  logic       [         31:0] noise_count;
  logic                       power_busy;
  logic                       power_final;

  lmk_acq_power u_power (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_q),
      .dump_i(valid && tag.period_end),
      .tag_i(tag),
      .head_i_i(head_i),
      .head_q_i(head_q),
      .shift_o(shift),
      .busy_o(power_busy),
      .peak_o(peak),
      .noise_sum_o(noise_sum),
      .noise_count_o(noise_count),
      .final_o(power_final)
  );

  // CONTROL AND STATUS
  acq_entry_t [ACQ_PEAKS-1:0] result_q;
  logic       [         31:0] noise_sum_q;
  logic       [         31:0] noise_count_q;
  logic                       done_q;
  logic                       done_pulse_q;
  logic                       rejected_q;
  logic                       glo_q;  // band flag of the record, apart from the settings

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      done_pulse_q <= 1'b0;
      rejected_q <= 1'b0;
      result_q <= '0;
      noise_sum_q <= '0;
      noise_count_q <= '0;
      glo_q <= 1'b0;
    end else begin
      done_pulse_q <= 1'b0;
      if (accept) begin
        busy_q <= 1'b1;
        done_q <= 1'b0;
        rejected_q <= 1'b0;
      end else if (reject) begin
        rejected_q <= 1'b1;
      end
      unique case (state_q)
        STATE_IDLE: begin
          if (accept) begin
            state_q <= STATE_SETUP;
          end
        end
        STATE_SETUP: begin
          if (feed_start) begin
            state_q <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (power_final) begin
            state_q <= STATE_RECORD;
            done_q <= 1'b1;
            done_pulse_q <= 1'b1;
            result_q <= peak;
            noise_sum_q <= noise_sum;
            noise_count_q <= noise_count;
            glo_q <= cfg_q.band == BAND_GLO;
          end
        end
        default: begin
          if (rec_valid_o && rec_ready_i) begin
            state_q <= STATE_IDLE;
            busy_q  <= 1'b0;
          end
        end
      endcase
    end
  end

  always_comb begin
    status_o = '0;
    status_o.busy = busy_q;
    status_o.done = done_q;
    status_o.rejected = rejected_q;
    for (int entry = 0; entry < ACQ_PEAKS; entry++) begin
      status_o.peak[entry].power = result_q[entry].power;
      status_o.peak[entry].lag   = result_q[entry].lag;
      status_o.peak[entry].bin   = result_q[entry].bin[7:0];
    end
    status_o.noise_sum   = noise_sum_q;
    status_o.noise_count = noise_count_q;
  end

  assign done_o = done_pulse_q;
  assign busy_o = busy_q;

  // ACQ RECORD
  always_comb begin
    rec_o = '0;
    rec_o.kind = REC_ACQ;
    rec_o.slot = REC_NO_SLOT;
    rec_o.flags[DUMP_F_BAND] = glo_q;
    rec_o.sample_time = start_sample_q;
    rec_o.aux = aux_q;
    for (int entry = 0; entry < ACQ_PEAKS; entry++) begin
      rec_o.payload[64*entry+:32] = result_q[entry].power;
      rec_o.payload[64*entry+32+:32] = {result_q[entry].bin, result_q[entry].lag};
    end
    rec_o.payload[256+:32] = noise_sum_q;
    rec_o.payload[288+:32] = noise_count_q;
  end

  // The record follows done_o by one cycle.
  logic rec_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (done_pulse_q) begin
      rec_valid_q <= 1'b1;
    end else if (rec_ready_i) begin
      rec_valid_q <= 1'b0;
    end
  end

  assign rec_valid_o = rec_valid_q;

  logic unused;

  assign unused = ^{snap_cfg_i.antenna, snap_status_i.busy, snap_status_i.done,
                    snap_status_i.rejected, snap_status_i.phase,
                    snap_status_i.start_sample[TIME_W-1:REC_TIME_W], cfg_q.start,
                    request_q.cfg.start};

  // ASSERTIONS
  `LMK_ASSERT(a_exclusive, !(busy_q && snap_busy_i), clk_i, rst_ni)
  `LMK_ASSERT(a_read_running, rd_req_o |-> state_q == STATE_RUN, clk_i, rst_ni)
  `LMK_ASSERT(a_feed_idle_after, state_q == STATE_RECORD |-> !feed_active && !power_busy, clk_i,
              rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_record_hold, rec_valid_o, rec_ready_i, rec_o, clk_i, rst_ni)
  `LMK_ASSERT(a_record_in_state, rec_valid_o == (state_q == STATE_RECORD && !done_pulse_q), clk_i,
              rst_ni)
  `LMK_ASSERT_KNOWN(a_known_done, done_o, clk_i, rst_ni)

endmodule
