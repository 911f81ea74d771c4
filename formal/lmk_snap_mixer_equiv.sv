// The snapshot's mixer index against a copy of the mixer with a GPS word of 1.
module lmk_snap_mixer_equiv
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_snap_pkg::*;
#(
    parameter logic [31:0] GPS_STEP = 32'd1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    take_settings_i,
    input snap_cfg_t               request_i,
    input logic [             1:0] state_i,
    input logic                    busy_i,
    input band_e                   band_i,
    input logic [            31:0] mix_step_i,
    input logic [            31:0] inc_i,
    input logic [     COUNT_W-1:0] length_i,
    input logic                    preset_i,
    input logic [            31:0] rho_start_i,
    input logic                    clear_i,
    input logic                    take_q_i,
    input logic [        1:0][31:0] mix_phase_i,
    input logic [        1:0][31:0] rho_i,
    input logic [     COUNT_W-1:0] count_i,
    input logic                    full_i,
    input logic                    synced_i,
    input logic [             1:0] open_i,
    input logic                    mixed_i,
    input logic [             2:0] last_pipe_i
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_PRESET = 2'd1;
  localparam logic [1:0] STATE_RUN = 2'd2;
  localparam logic [1:0] STATE_DRAIN = 2'd3;
  localparam int unsigned WIDE_W = 52;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // MUTATED MIXER
  // The copy takes its word where the design does and steps with every pair the path mixes. The
  // wide resampler phase, the opening samples and the takes after the path is full bound the
  // number of pairs of a capture, which keeps the copy's index at 0 for GPS.
  logic [31:0]       step_q;
  logic [1:0][31:0]  phase_q;
  logic              armed_q;  // preset since the last settings
  logic              live_q;  // preset since the last clear
  logic [WIDE_W-1:0] rho_wide_q;  // lane 0 phase without the wrap
  logic [31:0]       rho_first_q;
  logic [WIDE_W-1:0] opens_q;  // opening samples taken since the preset
  logic [1:0]        late_q;  // pairs taken while the path is full

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      phase_q <= '0;
      armed_q <= 1'b0;
      live_q <= 1'b0;
      rho_wide_q <= '0;
      rho_first_q <= '0;
      opens_q <= '0;
      late_q <= '0;
    end else begin
      if (take_settings_i) begin
        step_q <= request_i.band == BAND_GLO ? mixer_step(request_i.fdma) : GPS_STEP;
        armed_q <= 1'b0;
      end
      if (clear_i || take_settings_i) live_q <= 1'b0;
      if (preset_i) begin
        phase_q[0] <= '0;
        phase_q[1] <= step_q;
        armed_q <= 1'b1;
        live_q <= 1'b1;
        rho_wide_q <= WIDE_W'(rho_start_i);
        rho_first_q <= rho_start_i;
        opens_q <= '0;
        late_q <= '0;
      end else if (take_q_i) begin
        for (int lane = 0; lane < 2; lane++) begin
          phase_q[lane] <= phase_q[lane] + {step_q[30:0], 1'b0};
        end
        rho_wide_q <= rho_wide_q + WIDE_W'({inc_i, 1'b0});
        opens_q <= opens_q + WIDE_W'(rho_i[0] < inc_i) + WIDE_W'(rho_i[1] < inc_i);
        if (full_i && late_q != 2'd3) late_q <= late_q + 2'd1;
      end
    end
  end

  logic mutated;

  assign mutated = step_q != mix_step_i;

  // The index is the mixer phase's only use, read when a pair is mixed.
  always_comb begin
    if (rst_ni && take_q_i) begin
      p_index0: assert (phase_q[0][31-:TRIG_INDEX_W] == mix_phase_i[0][31-:TRIG_INDEX_W]);
      p_index1: assert (phase_q[1][31-:TRIG_INDEX_W] == mix_phase_i[1][31-:TRIG_INDEX_W]);
    end
  end

  // LEMMAS
  always_comb begin
    if (rst_ni) begin
      l_step: assert (!mutated || (mix_step_i == '0 && step_q == GPS_STEP && band_i == BAND_GPS
                                   && (inc_i == INC_GPS_FULL || inc_i == INC_GPS_HALF)));
      l_take: assert (!take_q_i || (armed_q && live_q && state_i != STATE_IDLE && state_i != STATE_PRESET));
      l_run: assert (!(state_i == STATE_RUN || state_i == STATE_DRAIN) || (armed_q && live_q));
      l_length: assert (!(armed_q || state_i != STATE_IDLE) || (length_i != '0 && length_i <= COUNT_W'(65536)));
      l_equal: assert (!armed_q || mutated || phase_q == mix_phase_i);
      l_mutated: assert (!armed_q || !mutated || (mix_phase_i == '0 && phase_q[1] == phase_q[0] + 32'd1
                                                   && !phase_q[0][0]));
      l_rho: assert (!armed_q || (rho_wide_q[31:0] == rho_i[0] && rho_i[1] == rho_i[0] + inc_i));
      l_bound: assert (!armed_q || !mutated || (phase_q[0] <= 32'(rho_wide_q >> 28)));
      l_wraps: assert (!armed_q || (rho_wide_q[WIDE_W-1:32] + WIDE_W'(rho_first_q < inc_i)
                                    == opens_q + WIDE_W'(rho_wide_q[31:0] < inc_i)));
      l_busy: assert (state_i == STATE_IDLE || busy_i);
      l_last: assert (last_pipe_i == '0 || ((state_i == STATE_RUN || state_i == STATE_DRAIN) && full_i
                                           && (last_pipe_i & (last_pipe_i - 3'd1)) == '0));
      l_drain: assert (state_i != STATE_DRAIN || full_i);
      l_inc: assert (!(armed_q || state_i != STATE_IDLE) || inc_i == INC_GPS_FULL || inc_i == INC_GPS_HALF
                     || inc_i == INC_GLO_FULL || inc_i == INC_GLO_HALF);
      l_preset: assert (state_i != STATE_PRESET || (count_i == '0 && !full_i && !synced_i && !mixed_i));
      l_count: assert (!live_q || (count_i <= length_i && full_i == (count_i == length_i)));
      l_opens: assert (!live_q || (opens_q <= WIDE_W'(count_i) + WIDE_W'(synced_i)
                                   + WIDE_W'(mixed_i && |open_i) + WIDE_W'(late_q)));
      l_late: assert (!live_q || ((full_i || late_q == '0) && late_q <= 2'd2 && (!take_q_i || late_q <= 2'd1)
                                  && (!(full_i && state_i == STATE_RUN) || late_q == '0)));
      l_limit: assert (!armed_q || rho_wide_q < (WIDE_W'(1) << 49));
    end
  end

endmodule

module lmk_snap_mixer_bind;
  bind lmk_snap lmk_snap_mixer_equiv u_mixer_equiv (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_settings_i(take_settings),
      .request_i      (request_q),
      .state_i        (state_q),
      .busy_i         (busy_q),
      .band_i         (band_q),
      .mix_step_i     (mix_step_q),
      .inc_i          (inc_q),
      .length_i       (length_q),
      .preset_i       (preset_done),
      .rho_start_i    ({preset_q, 6'd0}),
      .clear_i        (path_clear),
      .take_q_i       (u_path.take_q),
      .mix_phase_i    (u_path.mix_phase_q),
      .rho_i          (u_path.rho_q),
      .count_i        (u_path.count_q),
      .full_i         (u_path.full_q),
      .synced_i       (u_path.synced_q),
      .open_i         (u_path.open_q),
      .mixed_i        (u_path.mixed_q),
      .last_pipe_i    ({u_path.dumped_last_q, u_path.coded_last_q, u_path.wr_last_q})
  );
endmodule
