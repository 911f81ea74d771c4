// Two copies of the search feed on the same inputs, for equivalence proofs of reset-value changes.
module lmk_acq_feed_equiv
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_acq_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    start_i,
    input logic [    MS_LEN_W-1:0] ms_len_i,
    input logic [             3:0] coherent_i,
    input logic [             7:0] noncoherent_i,
    input logic [             7:0] lag_first_i,
    input logic [             7:0] lag_count_i,
    input logic signed [BIN_W-1:0] bin_first_i,
    input logic [             7:0] bin_count_i,
    input logic [            31:0] spacing_i,
    input logic [            31:0] rate_first_i,
    input logic [            63:0] rd_data_i
);

  // COPIES
  // The proof script changes one reset value in u_gate only.
  logic                                gold_active;
  logic                                gold_rd_req;
  logic        [      SNAP_ADDR_W-1:0] gold_rd_addr;
  logic                                gold_load;
  logic                                gold_valid;
  logic signed [            ROT_W-1:0] gold_x_i;
  logic signed [            ROT_W-1:0] gold_x_q;
  logic signed [            ROT_W-1:0] gold_neg_x_i;
  logic signed [            ROT_W-1:0] gold_neg_x_q;
  acq_tag_t                            gold_tag;
  logic                                gate_active;
  logic                                gate_rd_req;
  logic        [      SNAP_ADDR_W-1:0] gate_rd_addr;
  logic                                gate_load;
  logic                                gate_valid;
  logic signed [            ROT_W-1:0] gate_x_i;
  logic signed [            ROT_W-1:0] gate_x_q;
  logic signed [            ROT_W-1:0] gate_neg_x_i;
  logic signed [            ROT_W-1:0] gate_neg_x_q;
  acq_tag_t                            gate_tag;

  lmk_acq_feed u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .ms_len_i(ms_len_i),
      .coherent_i(coherent_i),
      .noncoherent_i(noncoherent_i),
      .lag_first_i(lag_first_i),
      .lag_count_i(lag_count_i),
      .bin_first_i(bin_first_i),
      .bin_count_i(bin_count_i),
      .spacing_i(spacing_i),
      .rate_first_i(rate_first_i),
      .active_o(gold_active),
      .rd_req_o(gold_rd_req),
      .rd_addr_o(gold_rd_addr),
      .rd_data_i(rd_data_i),
      .load_o(gold_load),
      .valid_o(gold_valid),
      .x_i_o(gold_x_i),
      .x_q_o(gold_x_q),
      .neg_x_i_o(gold_neg_x_i),
      .neg_x_q_o(gold_neg_x_q),
      .tag_o(gold_tag)
  );

  lmk_acq_feed u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .ms_len_i(ms_len_i),
      .coherent_i(coherent_i),
      .noncoherent_i(noncoherent_i),
      .lag_first_i(lag_first_i),
      .lag_count_i(lag_count_i),
      .bin_first_i(bin_first_i),
      .bin_count_i(bin_count_i),
      .spacing_i(spacing_i),
      .rate_first_i(rate_first_i),
      .active_o(gate_active),
      .rd_req_o(gate_rd_req),
      .rd_addr_o(gate_rd_addr),
      .rd_data_i(rd_data_i),
      .load_o(gate_load),
      .valid_o(gate_valid),
      .x_i_o(gate_x_i),
      .x_q_o(gate_x_q),
      .neg_x_i_o(gate_neg_x_i),
      .neg_x_q_o(gate_neg_x_q),
      .tag_o(gate_tag)
  );

  // POWER-ON STATE
  // Both copies wake up with the same contents in the registers that have no reset, and the first
  // cycle is in reset. Later resets may come at any time.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (u_gold.index1_q == u_gate.index1_q);
      assume (u_gold.tag1_q == u_gate.tag1_q);
      assume (u_gold.index_sel_q == u_gate.index_sel_q);
      assume (u_gold.tag_sel_q == u_gate.tag_sel_q);
      assume (u_gold.word_q == u_gate.word_q);
      assume (u_gold.x_i_q == u_gate.x_i_q);
      assume (u_gold.x_q_q == u_gate.x_q_q);
      assume (u_gold.neg_x_i_q == u_gate.neg_x_i_q);
      assume (u_gold.neg_x_q_q == u_gate.neg_x_q_q);
      assume (u_gold.tag2_q == u_gate.tag2_q);
    end
  end

  // OUTPUTS
  always_comb begin
    p_active: assert (gold_active == gate_active);
    p_rd_req: assert (gold_rd_req == gate_rd_req);
    p_rd_addr: assert (gold_rd_addr == gate_rd_addr);
    p_load: assert (gold_load == gate_load);
    p_valid: assert (gold_valid == gate_valid);
    p_x_i: assert (gold_x_i == gate_x_i);
    p_x_q: assert (gold_x_q == gate_x_q);
    p_neg_x_i: assert (gold_neg_x_i == gate_neg_x_i);
    p_neg_x_q: assert (gold_neg_x_q == gate_neg_x_q);
    p_tag: assert (gold_tag == gate_tag);
  end

  // LEMMAS
  // The copies may differ only in the first-sample flag while no pass runs, and in the read
  // flags while their stage holds no sample.
  always_comb begin
    l_first: assert (u_gold.first_q == u_gate.first_q || !u_gold.active_q);
    l_read1: assert (u_gold.read1_q == u_gate.read1_q || !u_gold.valid1_q);
    l_read_sel: assert (u_gold.read_sel_q == u_gate.read_sel_q || !u_gold.valid_sel_q);
    l_rd_req: assert (u_gold.rd_req_q == u_gate.rd_req_q);
    l_start: assert (!u_gold.active_q || u_gold.valid1_q || u_gold.sample_q == '0);
    l_active: assert (u_gold.active_q == u_gate.active_q);
    l_sample: assert (u_gold.sample_q == u_gate.sample_q);
    l_ms_left: assert (u_gold.ms_left_q == u_gate.ms_left_q);
    l_coherent_left: assert (u_gold.coherent_left_q == u_gate.coherent_left_q);
    l_period_left: assert (u_gold.period_left_q == u_gate.period_left_q);
    l_first_period: assert (u_gold.first_period_q == u_gate.first_period_q);
    l_bin_left: assert (u_gold.bin_left_q == u_gate.bin_left_q);
    l_group_left: assert (u_gold.group_left_q == u_gate.group_left_q);
    l_group: assert (u_gold.group_q == u_gate.group_q);
    l_bin: assert (u_gold.bin_q == u_gate.bin_q);
    l_rate: assert (u_gold.rate_q == u_gate.rate_q);
    l_theta: assert (u_gold.theta_q == u_gate.theta_q);
    l_valid1: assert (u_gold.valid1_q == u_gate.valid1_q);
    l_load1: assert (u_gold.load1_q == u_gate.load1_q);
    l_index1: assert (u_gold.index1_q == u_gate.index1_q);
    l_tag1: assert (u_gold.tag1_q == u_gate.tag1_q);
    l_valid_sel: assert (u_gold.valid_sel_q == u_gate.valid_sel_q);
    l_load_sel: assert (u_gold.load_sel_q == u_gate.load_sel_q);
    l_index_sel: assert (u_gold.index_sel_q == u_gate.index_sel_q);
    l_tag_sel: assert (u_gold.tag_sel_q == u_gate.tag_sel_q);
    l_word: assert (u_gold.word_q == u_gate.word_q);
    l_valid2: assert (u_gold.valid2_q == u_gate.valid2_q);
  end

endmodule
