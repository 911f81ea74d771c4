// Snapshot reader and carrier wipe of the search passes.
module lmk_acq_feed
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,  // first sample of the search next cycle
    input logic [MS_LEN_W-1:0] ms_len_i,  // 2N
    input logic [3:0] coherent_i,
    input logic [7:0] noncoherent_i,
    input logic [7:0] lag_first_i,
    input logic [7:0] lag_count_i,
    input logic signed [BIN_W-1:0] bin_first_i,
    input logic [7:0] bin_count_i,
    input logic [31:0] spacing_i,
    input logic [31:0] rate_first_i,  // bin_first x spacing mod 2^32
    output logic active_o,
    output logic rd_req_o,
    output logic [SNAP_ADDR_W-1:0] rd_addr_o,
    input logic [63:0] rd_data_i,
    output logic load_o,  // first sample of the search, one stage ahead
    output logic valid_o,
    output logic signed [ROT_W-1:0] x_i_o,
    output logic signed [ROT_W-1:0] x_q_o,
    output logic signed [ROT_W-1:0] neg_x_i_o,
    output logic signed [ROT_W-1:0] neg_x_q_o,
    output acq_tag_t tag_o
);

  `include "lmk_assert.svh"

  // PASS COUNTERS
  // Down-counters, so that every end-of-range test compares with zero.
  logic                             active_q;
  logic                             first_q;
  logic        [SAMPLE_INDEX_W-1:0] sample_q;
  logic        [      MS_LEN_W-1:0] ms_left_q;
  logic        [               3:0] coherent_left_q;
  logic        [               7:0] period_left_q;
  logic                             first_period_q;
  logic        [               7:0] bin_left_q;
  logic        [               7:0] group_left_q;
  logic        [       GROUP_W-1:0] group_q;
  logic signed [         BIN_W-1:0] bin_q;
  logic        [              31:0] rate_q;
  logic        [              31:0] theta_q;
  logic                             ms_end;
  logic                             bin_last;
  logic                             group_last;
  acq_tag_t                         tag;

  assign ms_end = ms_left_q == '0;
  assign bin_last = bin_left_q == '0;
  assign group_last = group_left_q == '0;

  always_comb begin
    tag.period_end = ms_end && coherent_left_q == '0;
    tag.pass_end = tag.period_end && period_left_q == '0;
    tag.final_sample = tag.pass_end && bin_last && group_last;
    tag.first_period = first_period_q;
    tag.last_period = period_left_q == '0;
    tag.group = group_q;
    tag.bin = bin_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      first_q <= 1'b0;
      sample_q <= '0;
      ms_left_q <= '0;
      coherent_left_q <= '0;
      period_left_q <= '0;
      first_period_q <= 1'b0;
      bin_left_q <= '0;
      group_left_q <= '0;
      group_q <= '0;
      bin_q <= '0;
      rate_q <= '0;
      theta_q <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      first_q <= 1'b1;
      sample_q <= '0;
      ms_left_q <= ms_len_i - MS_LEN_W'(1);
      coherent_left_q <= coherent_i - 4'd1;
      period_left_q <= noncoherent_i - 8'd1;
      first_period_q <= 1'b1;
      bin_left_q <= bin_count_i - 8'd1;
      group_left_q <= lag_count_i - 8'd1;
      group_q <= GROUP_W'(lag_first_i);
      bin_q <= bin_first_i;
      rate_q <= rate_first_i;
      theta_q <= '0;
    end else if (active_q) begin
      first_q   <= 1'b0;
      ms_left_q <= ms_end ? ms_len_i - MS_LEN_W'(1) : ms_left_q - MS_LEN_W'(1);
      if (ms_end) begin
        coherent_left_q <= tag.period_end ? coherent_i - 4'd1 : coherent_left_q - 4'd1;
      end
      if (tag.period_end) begin
        period_left_q  <= tag.pass_end ? noncoherent_i - 8'd1 : period_left_q - 8'd1;
        first_period_q <= tag.pass_end;
      end
      if (tag.pass_end) begin
        sample_q <= '0;
        theta_q  <= '0;
        if (bin_last) begin
          bin_left_q <= bin_count_i - 8'd1;
          bin_q <= bin_first_i;
          rate_q <= rate_first_i;
          group_left_q <= group_left_q - 8'd1;
          group_q <= group_q + GROUP_W'(1);
        end else begin
          bin_left_q <= bin_left_q - 8'd1;
          bin_q <= bin_q + BIN_W'(1);
          rate_q <= add_select(rate_q, spacing_i, 1'b0) [31:0];
        end
        if (tag.final_sample) begin
          active_q <= 1'b0;
        end
      end else begin
        sample_q <= sample_q + SAMPLE_INDEX_W'(1);
        theta_q  <= add_select(theta_q, rate_q, 1'b0) [31:0];
      end
    end
  end

  // READ REQUEST
  // The request is registered, so it is formed from the counters' next values, where the low
  // four sample bits come to 0.
  logic rd_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_q <= 1'b0;
    end else if (start_i) begin
      rd_req_q <= 1'b1;
    end else if (active_q) begin
      rd_req_q <= tag.pass_end ? !tag.final_sample : sample_q[3:0] == 4'hF;
    end else begin
      rd_req_q <= 1'b0;
    end
  end

  assign active_o  = active_q;
  assign rd_req_o  = rd_req_q;
  assign rd_addr_o = sample_q[SAMPLE_INDEX_W-1:4];

  // MEMORY DATA
  // The snapshot registers its read data, so the word arrives two cycles after the request and
  // meets the sample select stage directly.
  logic                        valid1_q;
  logic                        read1_q;
  logic                        load1_q;
  logic     [TRIG_INDEX_W-1:0] index1_q;
  acq_tag_t                    tag1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      read1_q  <= 1'b0;
      load1_q  <= 1'b0;
    end else begin
      valid1_q <= active_q;
      read1_q  <= rd_req_o;
      load1_q  <= active_q && first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_q) begin
      index1_q <= theta_q[31-:TRIG_INDEX_W];
      tag1_q   <= tag;
    end
  end

  // SAMPLE SELECT
  logic                        valid_sel_q;
  logic                        read_sel_q;
  logic                        load_sel_q;
  logic     [TRIG_INDEX_W-1:0] index_sel_q;
  acq_tag_t                    tag_sel_q;
  logic     [            63:0] word_q;
  logic     [             3:0] nibble;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_sel_q <= 1'b0;
      read_sel_q  <= 1'b0;
      load_sel_q  <= 1'b0;
    end else begin
      valid_sel_q <= valid1_q;
      read_sel_q  <= read1_q;
      load_sel_q  <= load1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      index_sel_q <= index1_q;
      tag_sel_q   <= tag1_q;
    end
    if (valid_sel_q) begin
      word_q <= read_sel_q ? rd_data_i >> 4 : word_q >> 4;
    end
  end

  assign nibble = read_sel_q ? rd_data_i[3:0] : word_q[3:0];
  assign load_o = load_sel_q;

  // CARRIER WIPE
  // A 2-bit code b stands for the level 2b + 1, which is {b, 1} read as a 3-bit signed value.
  logic signed [ROT_W-1:0] level_i;
  logic signed [ROT_W-1:0] level_q;
  logic signed [ROT_W-1:0] cos_v;
  logic signed [ROT_W-1:0] sin_v;
  logic signed [ROT_W-1:0] rot_i;
  logic signed [ROT_W-1:0] rot_q;

  assign level_i = ROT_W'($signed({nibble[1:0], 1'b1}));
  assign level_q = ROT_W'($signed({nibble[3:2], 1'b1}));
  assign cos_v   = ROT_W'(carr_cos(index_sel_q));
  assign sin_v   = ROT_W'(carr_sin(index_sel_q));
  assign rot_i   = level_i * cos_v + level_q * sin_v;
  assign rot_q   = level_q * cos_v - level_i * sin_v;

  logic                    valid2_q;
  logic signed [ROT_W-1:0] x_i_q;
  logic signed [ROT_W-1:0] x_q_q;
  logic signed [ROT_W-1:0] neg_x_i_q;
  logic signed [ROT_W-1:0] neg_x_q_q;
  acq_tag_t                tag2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid_sel_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_sel_q) begin
      x_i_q <= rot_i;
      x_q_q <= rot_q;
      neg_x_i_q <= -rot_i;
      neg_x_q_q <= -rot_q;
      tag2_q <= tag_sel_q;
    end
  end

  assign valid_o = valid2_q;
  assign x_i_o = x_i_q;
  assign x_q_o = x_q_q;
  assign neg_x_i_o = neg_x_i_q;
  assign neg_x_q_o = neg_x_q_q;
  assign tag_o = tag2_q;

  // ASSERTIONS
  `LMK_ASSERT(a_start_idle, start_i |-> !active_q, clk_i, rst_ni)
  `LMK_ASSERT(a_read_due, rd_req_q == (active_q && sample_q[3:0] == 4'd0), clk_i, rst_ni)
  `LMK_ASSERT(a_rotation_range,
              valid_sel_q |-> rot_i <= 24 && rot_i >= -24 && rot_q <= 24 && rot_q >= -24, clk_i,
              rst_ni)
  `LMK_ASSERT(a_pass_in_memory,
              active_q |-> sample_q < SAMPLE_INDEX_W'(SNAP_WORDS * 16 - 1) || tag.pass_end, clk_i,
              rst_ni)

endmodule
