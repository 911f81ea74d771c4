// Snapshot capture of one band stream into the search memory.
module lmk_snap
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_snap_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  sched_time_t                    time_i,
    input  ring_bus_t    [   NUM_RING-1:0] bus_i,
    input  snap_cfg_t                      cfg_i,
    output snap_status_t                   status_o,
    output logic                           done_o,
    output logic                           busy_o,
    input  logic                           acq_busy_i,
    input  logic                           rd_req_i,
    input  logic         [SNAP_ADDR_W-1:0] rd_addr_i,
    output logic         [           63:0] rd_data_o
);

  `include "lmk_assert.svh"

  localparam int unsigned MACROS = 2;
  localparam int unsigned MACRO_WORDS = SNAP_WORDS / MACROS;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned HIGH_W = BLOCK_ABS_W - BLOCK_W;
  localparam int unsigned PRESET_STEPS = PRESET_W + 3;  // the last multiply step is count 1
  localparam int unsigned PRESET_COUNT_W = $clog2(PRESET_STEPS + 1);
  localparam int unsigned PRESET_FIRST_STEP = 2;  // B0 = A + 2
  localparam logic [COUNT_W-1:0] LENGTH_MAX = COUNT_W'(SNAP_WORDS * SNAP_SAMPLES_PER_WORD);

  typedef enum logic [1:0] {
    STATE_IDLE   = 2'd0,
    STATE_PRESET = 2'd1,
    STATE_RUN    = 2'd2,
    STATE_DRAIN  = 2'd3
  } state_e;

  // ABSOLUTE BLOCK COUNT
  // Antenna 0 shows the blocks of every antenna, because all rings complete in lockstep. The
  // buses are registered first, and the upper bits take a wrap of the 16-bit index one cycle
  // after it, which keeps the long increment off the input path.
  logic [NUM_BAND-1:0]              seen_q;
  logic [NUM_BAND-1:0][BLOCK_W-1:0] seen_block_q;
  logic [NUM_BAND-1:0][BLOCK_W-1:0] newest_low_q;
  logic [NUM_BAND-1:0][ HIGH_W-1:0] newest_high_q;
  logic [NUM_BAND-1:0]              wrap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      seen_block_q <= '0;
      newest_low_q <= '1;
      newest_high_q <= '1;
      wrap_q <= '0;
    end else begin
      for (int band = 0; band < NUM_BAND; band++) begin
        seen_q[band] <= bus_i[band].valid && bus_i[band].pair == '0;
        seen_block_q[band] <= bus_i[band].block;
        wrap_q[band] <= 1'b0;
        if (wrap_q[band]) begin
          newest_high_q[band] <= newest_high_q[band] + HIGH_W'(1);
        end
        // A block ahead of the newest by less than half the index range is newer.
        if (seen_q[band] && $signed(seen_block_q[band] - newest_low_q[band]) > 0) begin
          newest_low_q[band] <= seen_block_q[band];
          wrap_q[band] <= seen_block_q[band] < newest_low_q[band];
        end
      end
    end
  end

  // START AND REJECTION
  // The start is checked in the cycle after the pulse, together with the block count of the
  // cycle before the pulse.
  state_e                  state_q;
  logic                    start_q;
  snap_cfg_t               request_q;
  logic                    accept;
  logic                    take_settings;
  logic                    reject;
  logic                    busy_q;
  logic                    done_q;
  logic                    rejected_q;
  logic                    complete_q;
  logic      [  ANT_W-1:0] antenna_q;
  band_e                   band_q;
  logic      [       31:0] mix_step_q;
  logic      [       31:0] inc_q;
  logic      [COUNT_W-1:0] length_q;
  logic                    length_ok;
  logic                    overrun;
  logic                    path_full;
  logic                    path_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q   <= 1'b0;
      request_q <= '0;
    end else begin
      start_q <= cfg_i.start;
      if (cfg_i.start) begin
        request_q <= cfg_i;
      end
    end
  end

  assign length_ok = request_q.length != '0 && request_q.length <= LENGTH_MAX;
  assign accept = start_q && !busy_q && !acq_busy_i && length_ok;
  assign reject = start_q && !accept;

  // The settings are taken by any start checked while the unit is idle, which keeps the outcome
  // of the check off their enables. They are used only after an accepted start.
  assign take_settings = start_q && state_q == STATE_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      rejected_q <= 1'b0;
      complete_q <= 1'b0;
      antenna_q <= '0;
      band_q <= BAND_GPS;
      mix_step_q <= '0;
      inc_q <= '0;
      length_q <= '0;
    end else begin
      if (take_settings) begin
        antenna_q <= request_q.antenna;
        band_q <= request_q.band;
        mix_step_q <= request_q.band == BAND_GLO ? mixer_step(request_q.fdma) : 32'd0;
        inc_q <= resampler_inc(request_q.band, request_q.half);
        length_q <= request_q.length;
      end
      if (accept) begin
        busy_q <= 1'b1;
        done_q <= 1'b0;
        rejected_q <= 1'b0;
        complete_q <= 1'b0;
      end else if (reject) begin
        rejected_q <= 1'b1;
      end
      if (overrun) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
        rejected_q <= 1'b1;
      end else if (path_last) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
        complete_q <= 1'b1;
      end
    end
  end

  // FIRST BLOCK AND RESAMPLER PHASE
  // The preset forms B0 = A + 2 in three steps (pending wrap, low half, carry into the high
  // half), then rho(64 B0) = 64 B0 inc mod 2^32 by shift and add over the low 26 bits.
  logic        [        PRESET_W-1:0] preset_a_q;
  logic        [        PRESET_W-1:0] preset_b_q;
  logic        [        PRESET_W-1:0] preset_q;
  logic        [  PRESET_COUNT_W-1:0] preset_count_q;
  logic                               carry_q;
  logic        [     BLOCK_ABS_W-1:0] next_block;
  logic        [         BLOCK_W-1:0] next_low_q;
  logic        [          HIGH_W-1:0] next_high_q;
  logic        [     BLOCK_ABS_W-1:0] current_block_q;
  logic                               taking_q;
  logic                               take;
  logic                               preset_done;
  logic                               path_clear;
  ring_bus_t                          source;
  logic signed [         BLOCK_W-1:0] block_ahead;
  logic        [           BLOCK_W:0] low_sum;
  logic        [PRESET_W-BLOCK_W-1:0] b0_high;

  // The source bus is registered, so the capture runs one cycle behind the bus.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source <= '0;
    end else begin
      source <= bus_i[{antenna_q, band_q}];
    end
  end

  assign block_ahead = $signed(source.block - next_low_q);
  assign overrun = state_q == STATE_RUN && source.valid && source.pair == '0 && block_ahead > 0;
  assign take = state_q == STATE_RUN && source.valid
             && (source.pair == '0 ? block_ahead == 0 : taking_q);
  assign preset_done = state_q == STATE_PRESET && preset_count_q == '0;
  assign path_clear = accept || overrun;
  assign b0_high = next_high_q[PRESET_W-BLOCK_W-1:0] + (PRESET_W - BLOCK_W)'(carry_q);
  assign low_sum = {1'b0, next_low_q} + (BLOCK_W + 1)'(PRESET_FIRST_STEP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      preset_a_q <= '0;
      preset_b_q <= '0;
      preset_q <= '0;
      preset_count_q <= '0;
      carry_q <= 1'b0;
      next_low_q <= '0;
      current_block_q <= '0;
      taking_q <= 1'b0;
    end else begin
      unique case (state_q)
        STATE_IDLE: begin
          if (accept) begin
            state_q <= STATE_PRESET;
          end
          if (take_settings) begin
            next_low_q <= newest_low_q[request_q.band];
            carry_q <= wrap_q[request_q.band];
            preset_a_q <= resampler_inc(request_q.band, request_q.half) [PRESET_W-1:0];
            preset_q <= '0;
            preset_count_q <= PRESET_COUNT_W'(PRESET_STEPS);
            taking_q <= 1'b0;
          end
        end
        STATE_PRESET: begin
          preset_count_q <= preset_count_q - PRESET_COUNT_W'(1);
          if (preset_count_q == PRESET_COUNT_W'(PRESET_STEPS)) begin
            carry_q <= 1'b0;
          end else if (preset_count_q == PRESET_COUNT_W'(PRESET_STEPS - 1)) begin
            next_low_q <= low_sum[BLOCK_W-1:0];
            carry_q <= low_sum[BLOCK_W];
          end else if (preset_count_q == PRESET_COUNT_W'(PRESET_STEPS - 2)) begin
            carry_q <= 1'b0;
            preset_b_q <= {b0_high, next_low_q};
          end else if (preset_count_q != '0) begin
            if (preset_b_q[0]) begin
              preset_q <= preset_q + preset_a_q;
            end
            preset_a_q <= preset_a_q << 1;
            preset_b_q <= preset_b_q >> 1;
          end else begin
            state_q <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (overrun) begin
            state_q <= STATE_IDLE;
          end else begin
            if (carry_q) begin
              carry_q <= 1'b0;
            end
            if (take && source.pair == '0) begin
              next_low_q <= next_low_q + BLOCK_W'(1);
              carry_q <= &next_low_q;
              current_block_q <= next_block;
            end
            taking_q <= take && source.pair != PAIR_W'(PAIRS_PER_BLOCK - 1);
            if (path_full) begin
              state_q <= STATE_DRAIN;
            end
          end
        end
        default: begin
          taking_q <= 1'b0;
          if (path_last) begin
            state_q <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // The high half of the next block takes every carry one cycle after it is raised (a wrap of
  // the newest block, of B0 = A + 2 or of a block taken), long before the next block is due.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_high_q <= '0;
    end else if (take_settings) begin
      next_high_q <= newest_high_q[request_q.band];
    end else if (carry_q && state_q != STATE_IDLE) begin
      next_high_q <= next_high_q + HIGH_W'(1);
    end
  end

  assign next_block = {next_high_q, next_low_q};

  // SAMPLE PATH
  logic [BAND_SAMPLE_W-2:0] pair_index;
  logic [BAND_SAMPLE_W-1:0] first_sample;
  logic [             31:0] first_phase;
  logic                     synced;
  logic                     wr;
  logic [  SNAP_ADDR_W-1:0] wr_addr;
  logic [             63:0] wr_data;

  // On pair 0 the block being taken is still the next block.
  assign pair_index = {source.pair == '0 ? next_block : current_block_q, source.pair};

  lmk_snap_path u_path (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(path_clear),
      .mix_step_i(mix_step_q),
      .inc_i(inc_q),
      .length_i(length_q),
      .preset_i(preset_done),
      .rho_start_i({preset_q, 6'd0}),
      .take_i(take),
      .pair_index_i(pair_index),
      .pair_i(source.sample),
      .full_o(path_full),
      .synced_o(synced),
      .first_sample_o(first_sample),
      .first_phase_o(first_phase),
      .wr_o(wr),
      .wr_addr_o(wr_addr),
      .wr_data_o(wr_data),
      .last_o(path_last)
  );

  // SNAPSHOT MEMORY
  logic [MACROS-1:0][63:0] ram_rdata;
  logic                    rd_macro_q;

  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    logic ram_req;
    logic [MACRO_ADDR_W-1:0] ram_addr;

    logic write_here;
    logic read_here;

    assign write_here = wr_addr[SNAP_ADDR_W-1] == 1'(m);
    assign read_here = rd_req_i && rd_addr_i[SNAP_ADDR_W-1] == 1'(m);
    assign ram_req = wr ? write_here : read_here;
    assign ram_addr = wr ? wr_addr[MACRO_ADDR_W-1:0] : rd_addr_i[MACRO_ADDR_W-1:0];

    lmk_ram_sp #(
        .DEPTH(MACRO_WORDS),
        .WIDTH(64)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(ram_req),
        .we_i(wr),
        .addr_i(ram_addr),
        .wdata_i(wr_data),
        .wmask_i('1),
        .rdata_o(ram_rdata[m])
    );
  end

  // READ DATA
  // The macro's read data arrive late in the cycle after the request, so the word is registered
  // and leaves the unit two cycles after its request.
  logic        rd_pending_q;
  logic [63:0] rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_macro_q   <= 1'b0;
      rd_pending_q <= 1'b0;
    end else begin
      rd_pending_q <= rd_req_i;
      if (rd_req_i) begin
        rd_macro_q <= rd_addr_i[SNAP_ADDR_W-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pending_q) begin
      rd_data_q <= ram_rdata[rd_macro_q];
    end
  end

  assign rd_data_o = rd_data_q;

  // STATUS
  // The start sample is formed once the first captured sample is known, with the capture's band.
  logic              synced_q;
  logic [TIME_W-1:0] start_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      start_sample_q <= '0;
    end else begin
      synced_q <= synced;
      if (synced_q) begin
        start_sample_q <= band_q == BAND_GLO ? TIME_W'({first_sample, 1'b0})
                                             : TIME_W'({first_sample, 2'b00});
      end
    end
  end

  always_comb begin
    status_o = '0;
    status_o.busy = busy_q;
    status_o.done = done_q;
    status_o.rejected = rejected_q;
    status_o.complete = complete_q;
    status_o.start_sample = start_sample_q;
    status_o.phase = first_phase;
  end

  // The done pulse leaves with busy falling and status done rising
  logic done_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pulse_q <= 1'b0;
    end else begin
      done_pulse_q <= path_last || overrun;
    end
  end

  assign done_o = done_pulse_q;
  assign busy_o = busy_q;

  // The capture follows the ring buses alone, and the round timing is not needed.
  logic unused;

  assign unused = ^{time_i, request_q.start};

  // ASSERTIONS
  logic              early_block;
  logic              take_prev_q;
  logic [PAIR_W-1:0] pair_prev_q;

  `LMK_ASSERT(a_read_idle, rd_req_i |-> !busy_q && !wr, clk_i, rst_ni)
  `LMK_ASSERT(a_write_busy, wr |-> busy_q, clk_i, rst_ni)
  `LMK_ASSERT(a_exclusive, !(busy_q && acq_busy_i), clk_i, rst_ni)
  `LMK_ASSERT(a_done_with_status, done_o |-> done_q && !busy_q, clk_i, rst_ni)

  assign early_block = source.valid && source.pair == '0 && $signed(source.block - next_low_q) >= 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_prev_q <= 1'b0;
      pair_prev_q <= '0;
    end else begin
      take_prev_q <= take;
      pair_prev_q <= source.pair;
    end
  end

  `LMK_ASSERT(
      a_preset_early,
      !(state_q == STATE_PRESET && preset_count_q < PRESET_COUNT_W'(PRESET_W) && early_block),
      clk_i, rst_ni)
  `LMK_ASSERT(a_carry_settled, take && source.pair == '0 |-> !carry_q, clk_i, rst_ni)
  `LMK_ASSERT(a_pairs_in_order,
              take && source.pair != '0 |-> take_prev_q && source.pair == pair_prev_q + 1'b1,
              clk_i, rst_ni)

endmodule
