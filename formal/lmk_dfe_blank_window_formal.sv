// Pulse blanker's window end from its per-window flags against the direct compare with the field.
module lmk_dfe_blank_window_formal
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   valid_i,
    input logic signed      [5:0] i_i,
    input logic signed      [5:0] q_i,
    input fe_sample_t             raw_i,
    input dfe_cfg_t               cfg_i
);

  logic                     valid;
  logic                     blank;
  logic signed        [5:0] i_out;
  logic signed        [5:0] q_out;
  logic                     agc_count;
  fe_sample_t               agc_sample;
  logic [BLANK_COUNT_W-1:0] count;

  lmk_dfe_blank #(
      .CLEAN_W(6)
  ) u_blank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .i_i         (i_i),
      .q_i         (q_i),
      .raw_i       (raw_i),
      .cfg_i       (cfg_i),
      .valid_o     (valid),
      .blank_o     (blank),
      .i_o         (i_out),
      .q_o         (q_out),
      .agc_count_o (agc_count),
      .agc_sample_o(agc_sample),
      .count_o     (count)
  );

  // The first cycle is in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // WINDOW RULE
  // The last step of a window of 2^(8 + WINDOW) steps, written out apart from the unit
  function automatic logic [23:0] last_step(input logic [3:0] window);
    return 24'((longint'(1) << (8 + window)) - 1);
  endfunction

  logic [15:0] reached;  // bit w: the count has reached the last step of window w

  always_comb begin
    for (int w = 0; w < 16; w++) begin
      reached[w] = u_blank.window_count_q >= last_step(4'(w));
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      p_end: assert (u_blank.window_end == (valid_i && reached[cfg_i.blank_window]));
      l_flags: assert (u_blank.window_full_q == reached);
      l_bound: assert (u_blank.window_count_q <= last_step(4'd15));
    end
  end

endmodule
