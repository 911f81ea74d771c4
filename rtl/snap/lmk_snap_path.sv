// Channel mixer, resampler, requantizer and word packer of the snapshot capture.
module lmk_snap_path
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_snap_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,         // start or abort, empties the path
    input  logic [             31:0] mix_step_i,      // mixer word, held during a capture
    input  logic [             31:0] inc_i,           // resampler word
    input  logic [      COUNT_W-1:0] length_i,
    input  logic                     preset_i,        // load the phases for the first pair
    input  logic [             31:0] rho_start_i,     // resampler phase at the first pair
    input  logic                     take_i,          // a pair of the capture on pair_i
    input  logic [BAND_SAMPLE_W-2:0] pair_index_i,    // band sample of lane 0, halved
    input  iq_t  [              1:0] pair_i,
    output logic                     full_o,          // every sample is in the resampler output
    output logic                     synced_o,        // pulse, start values below are new
    output logic [BAND_SAMPLE_W-1:0] first_sample_o,
    output logic [             31:0] first_phase_o,
    output logic                     wr_o,
    output logic [  SNAP_ADDR_W-1:0] wr_addr_o,
    output logic [             63:0] wr_data_o,
    output logic                     last_o           // pulse with the write of the last word
);

  `include "lmk_assert.svh"

  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned WORD_SAMPLES = SNAP_SAMPLES_PER_WORD;

  typedef logic signed [MIX_W-1:0] mix_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // BUS REGISTER
  logic                     take_q;
  logic [BAND_SAMPLE_W-2:0] pair_index_q;
  iq_t  [              1:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else begin
      take_q <= take_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      pair_index_q <= pair_index_i;
      pair_q <= pair_i;
    end
  end

  // MIXER AND RESAMPLER PHASE
  // Both lanes keep a phase register of their own, so no adder sits in front of the table.
  logic [ 1:0][31:0] mix_phase_q;
  logic [ 1:0][31:0] rho_q;
  logic [31:0]       rho_lane0;
  logic [31:0]       rho_lane1;
  mix_t [ 1:0]       mix_i;
  mix_t [ 1:0]       mix_q;

  assign rho_lane0 = rho_q[0];
  assign rho_lane1 = rho_q[1];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [TRIG_INDEX_W-1:0] index;
      logic signed [CARR_TABLE_W-1:0] cos_v;
      logic signed [CARR_TABLE_W-1:0] sin_v;
      mix_t rail_i;
      mix_t rail_q;
      index = mix_phase_q[lane][31-:TRIG_INDEX_W];
      cos_v = carr_cos(index);
      sin_v = carr_sin(index);
      rail_i = MIX_W'(pair_q[lane].i);
      rail_q = MIX_W'(pair_q[lane].q);
      mix_i[lane] = rail_i * MIX_W'(cos_v) + rail_q * MIX_W'(sin_v);
      mix_q[lane] = rail_q * MIX_W'(cos_v) - rail_i * MIX_W'(sin_v);
    end
  end

  logic                           mixed_q;
  mix_t [              1:0]       mixed_i_q;
  mix_t [              1:0]       mixed_q_q;
  logic [              1:0]       open_q;
  logic [BAND_SAMPLE_W-2:0]       mixed_pair_q;
  logic [              1:0][31:0] mixed_rho_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mixed_q <= 1'b0;
      mix_phase_q <= '0;
      rho_q <= '0;
    end else begin
      mixed_q <= take_q && !clear_i;
      if (preset_i) begin
        mix_phase_q[0] <= '0;
        mix_phase_q[1] <= mix_step_i;
        rho_q[0] <= rho_start_i;
        rho_q[1] <= rho_start_i + inc_i;
      end else if (take_q) begin
        for (int lane = 0; lane < 2; lane++) begin
          mix_phase_q[lane] <= add_split(mix_phase_q[lane], {mix_step_i[30:0], 1'b0});
          rho_q[lane] <= add_split(rho_q[lane], {inc_i[30:0], 1'b0});
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_q) begin
      mixed_i_q <= mix_i;
      mixed_q_q <= mix_q;
      open_q[0] <= rho_lane0 < inc_i;
      open_q[1] <= rho_lane1 < inc_i;
      mixed_pair_q <= pair_index_q;
      mixed_rho_q[0] <= rho_lane0;
      mixed_rho_q[1] <= rho_lane1;
    end
  end

  // ACCUMULATE AND DUMP
  logic               synced_q;
  logic               full_q;
  logic [COUNT_W-1:0] count_q;
  sum_t               acc_i_q;
  sum_t               acc_q_q;
  logic               dumped_q;
  logic               dumped_last_q;
  sum_t               out_i_q;
  sum_t               out_q_q;
  logic               dump;
  sum_t               out_i;
  sum_t               out_q;
  sum_t               acc_i_next;
  sum_t               acc_q_next;

  always_comb begin
    dump = 1'b0;
    out_i = acc_i_q;
    out_q = acc_q_q;
    acc_i_next = acc_i_q + SUM_W'(mixed_i_q[0]) + SUM_W'(mixed_i_q[1]);
    acc_q_next = acc_q_q + SUM_W'(mixed_q_q[0]) + SUM_W'(mixed_q_q[1]);
    if (open_q[0]) begin
      dump = synced_q;
      acc_i_next = SUM_W'(mixed_i_q[0]) + SUM_W'(mixed_i_q[1]);
      acc_q_next = SUM_W'(mixed_q_q[0]) + SUM_W'(mixed_q_q[1]);
    end else if (open_q[1]) begin
      dump = synced_q;
      out_i = acc_i_q + SUM_W'(mixed_i_q[0]);
      out_q = acc_q_q + SUM_W'(mixed_q_q[0]);
      acc_i_next = SUM_W'(mixed_i_q[1]);
      acc_q_next = SUM_W'(mixed_q_q[1]);
    end
  end

  assign synced_o = mixed_q && !synced_q && !full_q && |open_q && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      full_q <= 1'b0;
      count_q <= '0;
      dumped_q <= 1'b0;
      dumped_last_q <= 1'b0;
    end else if (clear_i) begin
      synced_q <= 1'b0;
      full_q <= 1'b0;
      count_q <= '0;
      dumped_q <= 1'b0;
      dumped_last_q <= 1'b0;
    end else begin
      dumped_q <= 1'b0;
      dumped_last_q <= 1'b0;
      if (mixed_q && !full_q) begin
        if (synced_o) begin
          synced_q <= 1'b1;
        end
        if (dump) begin
          dumped_q <= 1'b1;
          count_q  <= count_q + COUNT_W'(1);
          if (count_q + COUNT_W'(1) == length_i) begin
            full_q <= 1'b1;
            dumped_last_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mixed_q && !full_q && (synced_q || |open_q)) begin
      acc_i_q <= acc_i_next;
      acc_q_q <= acc_q_next;
    end
    if (dump) begin
      out_i_q <= out_i;
      out_q_q <= out_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_sample_o <= '0;
      first_phase_o  <= '0;
    end else if (synced_o) begin
      first_sample_o <= {mixed_pair_q, !open_q[0]};
      first_phase_o  <= open_q[0] ? mixed_rho_q[0] : mixed_rho_q[1];
    end
  end

  assign full_o = full_q;

  // REQUANTIZER
  logic [ LEVEL_W-1:0] level_q;
  logic [   LEVEL_W:0] threshold;
  logic [   SUM_W-1:0] mag_i;
  logic [   SUM_W-1:0] mag_q;
  logic [         1:0] code_i;
  logic [         1:0] code_q;
  logic                coded_q;
  logic                coded_last_q;
  logic [NIBBLE_W-1:0] coded_q_nibble;

  assign mag_i = out_i_q[SUM_W-1] ? SUM_W'(-out_i_q) : out_i_q;
  assign mag_q = out_q_q[SUM_W-1] ? SUM_W'(-out_q_q) : out_q_q;
  assign threshold = (LEVEL_W + 1)'(level_q) + (LEVEL_W + 1)'(level_q >> 2);

  // A code is {sign, sign ^ big}, the levels +1, +3, -3 and -1.
  always_comb begin
    logic big_i;
    logic big_q;
    big_i  = (LEVEL_W + 1)'({mag_i, 5'd0}) >= threshold;
    big_q  = (LEVEL_W + 1)'({mag_q, 5'd0}) >= threshold;
    code_i = {out_i_q[SUM_W-1], out_i_q[SUM_W-1] ^ big_i};
    code_q = {out_q_q[SUM_W-1], out_q_q[SUM_W-1] ^ big_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      coded_q <= 1'b0;
      coded_last_q <= 1'b0;
    end else if (clear_i) begin
      level_q <= '0;
      coded_q <= 1'b0;
      coded_last_q <= 1'b0;
    end else begin
      coded_q <= dumped_q;
      coded_last_q <= dumped_last_q;
      if (dumped_q) begin
        level_q <= level_q - (level_q >> 4) + LEVEL_W'(mag_i) + LEVEL_W'(mag_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dumped_q) begin
      coded_q_nibble <= {code_q, code_i};
    end
  end

  // WORD PACKER
  logic [    COUNT_W-1:0] packed_count_q;
  logic [           63:0] word_q;
  logic [           63:0] word_next;
  logic [            3:0] nibble;
  logic                   wr_q;
  logic                   wr_last_q;
  logic [SNAP_ADDR_W-1:0] wr_addr_q;
  logic [           63:0] wr_data_q;

  assign nibble = packed_count_q[3:0];

  always_comb begin
    word_next = nibble == 4'd0 ? 64'd0 : word_q;
    word_next[NIBBLE_W*nibble+:NIBBLE_W] = coded_q_nibble;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packed_count_q <= '0;
      wr_q <= 1'b0;
      wr_last_q <= 1'b0;
    end else if (clear_i) begin
      packed_count_q <= '0;
      wr_q <= 1'b0;
      wr_last_q <= 1'b0;
    end else begin
      wr_q <= coded_q && (nibble == 4'(WORD_SAMPLES - 1) || coded_last_q);
      wr_last_q <= coded_q && coded_last_q;
      if (coded_q) begin
        packed_count_q <= packed_count_q + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (coded_q) begin
      word_q <= word_next;
      wr_addr_q <= packed_count_q[4+:SNAP_ADDR_W];
      wr_data_q <= word_next;
    end
  end

  assign wr_o = wr_q;
  assign wr_addr_o = wr_addr_q;
  assign wr_data_o = wr_data_q;
  assign last_o = wr_last_q;

  // ASSERTIONS
  `LMK_ASSERT(a_one_open, !(mixed_q && open_q[0] && open_q[1]), clk_i, rst_ni)
  `LMK_ASSERT(a_count_bound, count_q <= length_i || !synced_q, clk_i, rst_ni)
  `LMK_ASSERT(a_last_written, last_o |-> wr_o, clk_i, rst_ni)

endmodule
