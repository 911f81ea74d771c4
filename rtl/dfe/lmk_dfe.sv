// Digital front end of one antenna: DC removal, AGC, two mixer and filter chains, two rings.
module lmk_dfe
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       strobe_i,
    input  logic                       valid_i,
    input  logic                       enable_i,
    input  fe_sample_t                 sample_i,
    input  dfe_cfg_t                   cfg_i,
    input  logic                       strobe_error_clear_i,
    output dfe_status_t                status_o,
    output logic         [ GAIN_W-1:0] gain_o,
    input  sched_time_t                time_i,
    input  round_ahead_t               round_ahead_i,
    output ring_bus_t                  gps_bus_o,
    output ring_bus_t                  glo_bus_o,
    output logic                       gps_done_o,
    output logic                       glo_done_o,
    output logic         [BLOCK_W-1:0] gps_newest_o,
    output logic         [BLOCK_W-1:0] glo_newest_o
);

  `include "lmk_assert.svh"

  localparam int unsigned DC_ACC_W = 22;
  localparam int unsigned CLEAN_W = 6;  // DC-free sample, within [-16, 16]
  localparam int unsigned FRACTION_W = 4;  // fraction bits below the clean sample's LSB
  localparam int unsigned NOTCH_W = CLEAN_W + FRACTION_W;
  localparam int unsigned MIX_W = 18;
  localparam int unsigned SUM_W = 26;
  localparam int unsigned GPS_HALF = 7;
  localparam int unsigned GLO_HALF = 5;
  localparam int unsigned GPS_DECIM = 4;
  localparam int unsigned GLO_DECIM = 2;
  localparam int GPS_COEF[GPS_HALF+1] = '{51, 46, 34, 19, 7, 0, -2, -1};
  localparam int GLO_COEF[GLO_HALF+1] = '{128, 77, 0, -16, 0, 3};

  // INPUT REGISTER
  fe_sample_t sample_q;
  logic       strobe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      strobe_q <= 1'b0;
    end else begin
      strobe_q <= strobe_i;
      if (strobe_i) begin
        sample_q <= sample_i;
      end
    end
  end

  // STROBE CHECK
  logic strobe_error_q;
  logic strobe_mismatch;

  assign strobe_mismatch = enable_i && (valid_i != strobe_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_error_q <= 1'b0;
    end else if (strobe_mismatch) begin
      strobe_error_q <= 1'b1;
    end else if (strobe_error_clear_i) begin
      strobe_error_q <= 1'b0;
    end
  end

  // DC REMOVAL
  logic signed [DC_ACC_W-1:0] dc_acc_q[2];
  logic signed [DC_ACC_W-1:0] dc_acc_d[2];
  logic signed [ CLEAN_W-1:0] clean   [2];
  logic signed [    FE_W-1:0] raw     [2];

  assign raw[0] = sample_q.i;
  assign raw[1] = sample_q.q;

  // A new shift restarts the estimate, because the old accumulator scaled by the new shift can
  // lie far outside the sample range.
  logic [3:0] dc_shift_q;
  logic       dc_restart;

  assign dc_restart = (cfg_i.dc_shift == '0) || (cfg_i.dc_shift != dc_shift_q);

  // The estimate is shifted by the previous step's shift, which equals the field whenever the
  // estimate is kept. The register file lies across the die, so its field only decides the
  // restart and never waits on the shift and subtraction ahead of the blanker.
  logic signed [CLEAN_W-1:0] kept[2];  // sample less the kept estimate

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      kept[r] = CLEAN_W'(raw[r]) - CLEAN_W'(dc_acc_q[r] >>> dc_shift_q);
      if (dc_restart) begin
        clean[r]    = CLEAN_W'(raw[r]);
        dc_acc_d[r] = '0;
      end else begin
        clean[r]    = kept[r];
        dc_acc_d[r] = dc_acc_q[r] + DC_ACC_W'(kept[r]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_acc_q[0] <= '0;
      dc_acc_q[1] <= '0;
      dc_shift_q  <= '0;
    end else if (strobe_q) begin
      dc_acc_q[0] <= dc_acc_d[0];
      dc_acc_q[1] <= dc_acc_d[1];
      dc_shift_q  <= cfg_i.dc_shift;
    end
  end

  // PULSE BLANKER
  logic                            blank_valid;
  logic                            blank_flag;
  logic signed [      CLEAN_W-1:0] blank_i;
  logic signed [      CLEAN_W-1:0] blank_q;
  logic                            agc_count;
  fe_sample_t                      agc_sample;
  logic        [BLANK_COUNT_W-1:0] blank_count;

  lmk_dfe_blank #(
      .CLEAN_W(CLEAN_W)
  ) u_blank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (strobe_q),
      .i_i         (clean[0]),
      .q_i         (clean[1]),
      .raw_i       (sample_q),
      .cfg_i       (cfg_i),
      .valid_o     (blank_valid),
      .blank_o     (blank_flag),
      .i_o         (blank_i),
      .q_o         (blank_q),
      .agc_count_o (agc_count),
      .agc_sample_o(agc_sample),
      .count_o     (blank_count)
  );

  // NOTCH SECTIONS
  logic                               notch_valid  [NOTCH_SECTIONS+1];
  logic                               notch_blank  [NOTCH_SECTIONS+1];
  logic signed   [       NOTCH_W-1:0] notch_i      [NOTCH_SECTIONS+1];
  logic signed   [       NOTCH_W-1:0] notch_q      [NOTCH_SECTIONS+1];
  notch_status_t [NOTCH_SECTIONS-1:0] notch_status;
  logic          [NOTCH_SECTIONS-1:0] notch_engage;

  assign notch_valid[0] = blank_valid;
  assign notch_blank[0] = blank_flag;
  assign notch_i[0]     = NOTCH_W'(blank_i) <<< FRACTION_W;
  assign notch_q[0]     = NOTCH_W'(blank_q) <<< FRACTION_W;

  for (genvar section = 0; section < NOTCH_SECTIONS; section++) begin : g_notch
    lmk_dfe_notch #(
        .DATA_W(NOTCH_W)
    ) u_notch (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (notch_valid[section]),
        .blank_i (notch_blank[section]),
        .i_i     (notch_i[section]),
        .q_i     (notch_q[section]),
        .cfg_i   (cfg_i.notch[section]),
        .valid_o (notch_valid[section+1]),
        .blank_o (notch_blank[section+1]),
        .i_o     (notch_i[section+1]),
        .q_o     (notch_q[section+1]),
        .status_o(notch_status[section]),
        .engage_o(notch_engage[section])
    );
  end

  // The flag has done its work once the sections have frozen on it
  logic unused_blank;
  assign unused_blank = notch_blank[NOTCH_SECTIONS];

  logic                      path_valid;
  logic signed [NOTCH_W-1:0] path_i;
  logic signed [NOTCH_W-1:0] path_q;

  assign path_valid = notch_valid[NOTCH_SECTIONS];
  assign path_i     = notch_i[NOTCH_SECTIONS];
  assign path_q     = notch_q[NOTCH_SECTIONS];

  // AGC
  logic [HIST_BINS-1:0][HIST_W-1:0] hist;
  logic [   GAIN_W-1:0]             gain;

  lmk_dfe_agc u_agc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (strobe_q),
      .count_i (agc_count),
      .sample_i(agc_sample),
      .cfg_i   (cfg_i),
      .hist_o  (hist),
      .gain_o  (gain)
  );

  assign gain_o                = gain;
  assign status_o.hist         = hist;
  assign status_o.gain         = gain;
  assign status_o.strobe_error = strobe_error_q;
  assign status_o.blank_count  = blank_count;
  assign status_o.notch        = notch_status;
  assign status_o.notch_engage = |notch_engage;

  // ROUND TIMING OF THE NEXT CYCLE
  // The rings form their bus a cycle ahead. Every DFE completes its blocks in the same cycles as
  // DFE 0, so its own GLONASS done pulse tells whether a round starts in the next cycle.
  localparam int unsigned ROUND_W = PHASE_W + CYCLE_W;

  sched_time_t               time_next;
  // The rings' unregistered buses are read only by their assertions
  /* verilator lint_off UNUSEDSIGNAL */
  ring_bus_t                 gps_bus_now;
  ring_bus_t                 glo_bus_now;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      start_next;
  logic        [ROUND_W-1:0] round_next;

  assign start_next = (glo_done_o && round_ahead_i.open) || round_ahead_i.due;

  always_comb begin
    round_next = {time_i.phase, time_i.cycle};
    if (start_next) begin
      round_next = '0;
    end else if (round_ahead_i.step) begin
      round_next = round_next + 1'b1;
    end
    time_next.round_start = start_next;
    time_next.phase       = round_next[ROUND_W-1:CYCLE_W];
    time_next.cycle       = round_next[CYCLE_W-1:0];
    time_next.running     = time_i.running || start_next;
  end

  // GPS CHAIN
  logic                    gps_mix_valid;
  logic signed [MIX_W-1:0] gps_mix_i;
  logic signed [MIX_W-1:0] gps_mix_q;
  logic                    gps_valid;
  iq_t                     gps_sample;

  lmk_dfe_mixer #(
      .IN_W (NOTCH_W),
      .OUT_W(MIX_W),
      .LEAD (DFE_LOOKAHEAD)
  ) u_gps_mixer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(path_valid),
      .i_i    (path_i),
      .q_i    (path_q),
      .fcw_i  (cfg_i.gps_fcw),
      .valid_o(gps_mix_valid),
      .i_o    (gps_mix_i),
      .q_o    (gps_mix_q)
  );

  lmk_dfe_fir #(
      .IN_W (MIX_W),
      .SUM_W(SUM_W),
      .HALF (GPS_HALF),
      .DECIM(GPS_DECIM),
      .FRAC (FRACTION_W),
      .LEAD (DFE_LOOKAHEAD),
      .COEF (GPS_COEF)
  ) u_gps_fir (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (gps_mix_valid),
      .i_i     (gps_mix_i),
      .q_i     (gps_mix_q),
      .shift_i (cfg_i.gps_shift),
      .valid_o (gps_valid),
      .sample_o(gps_sample)
  );

  lmk_dfe_ring u_gps_ring (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (gps_valid),
      .sample_i(gps_sample),
      .time_i  (time_i),
      .time_next_i(time_next),
      .bus_o   (gps_bus_now),
      .bus_registered_o(gps_bus_o),
      .done_o  (gps_done_o),
      .newest_o(gps_newest_o)
  );

  // GLONASS CHAIN
  logic                    glo_mix_valid;
  logic signed [MIX_W-1:0] glo_mix_i;
  logic signed [MIX_W-1:0] glo_mix_q;
  logic                    glo_valid;
  iq_t                     glo_sample;

  lmk_dfe_mixer #(
      .IN_W (NOTCH_W),
      .OUT_W(MIX_W),
      .LEAD (DFE_LOOKAHEAD)
  ) u_glo_mixer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(path_valid),
      .i_i    (path_i),
      .q_i    (path_q),
      .fcw_i  (cfg_i.glo_fcw),
      .valid_o(glo_mix_valid),
      .i_o    (glo_mix_i),
      .q_o    (glo_mix_q)
  );

  lmk_dfe_fir #(
      .IN_W (MIX_W),
      .SUM_W(SUM_W),
      .HALF (GLO_HALF),
      .DECIM(GLO_DECIM),
      .FRAC (FRACTION_W),
      .LEAD (DFE_LOOKAHEAD),
      .COEF (GLO_COEF)
  ) u_glo_fir (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (glo_mix_valid),
      .i_i     (glo_mix_i),
      .q_i     (glo_mix_q),
      .shift_i (cfg_i.glo_shift),
      .valid_o (glo_valid),
      .sample_o(glo_sample)
  );

  lmk_dfe_ring u_glo_ring (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (glo_valid),
      .sample_i(glo_sample),
      .time_i  (time_i),
      .time_next_i(time_next),
      .bus_o   (glo_bus_now),
      .bus_registered_o(glo_bus_o),
      .done_o  (glo_done_o),
      .newest_o(glo_newest_o)
  );

  // ASSERTIONS
  `LMK_ASSERT(TimeAhead, time_i == $past(time_next), clk_i, rst_ni)
  // GPS block b and GLONASS block 2b + 1 complete on the same input sample.
  `LMK_ASSERT(GpsWithOddGlo, gps_done_o |-> (glo_done_o && glo_newest_o[0]), clk_i, rst_ni)
  `LMK_ASSERT(GpsNewestPaired, gps_done_o |-> (glo_newest_o == {gps_newest_o[BLOCK_W-2:0], 1'b1}),
              clk_i, rst_ni)
  `LMK_ASSERT(
      DcBounded,
      strobe_q |-> ((clean[0] >= -16) && (clean[0] <= 16) && (clean[1] >= -16) && (clean[1] <= 16)),
      clk_i, rst_ni)
  /* verilator lint_off TICKCOUNT */
  `LMK_ASSERT(PathLatency, path_valid |-> $past(strobe_q, DFE_PATH_CYCLES), clk_i, rst_ni)
  /* verilator lint_on TICKCOUNT */
  `LMK_ASSERT_KNOWN(StatusKnown, status_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(DoneKnown, {gps_done_o, glo_done_o}, clk_i, rst_ni)

endmodule
