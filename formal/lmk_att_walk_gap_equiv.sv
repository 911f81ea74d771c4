// Gap flag of the attitude walk against a copy that leaves reset set.
module lmk_att_walk_gap_equiv
  import lmk_pkg::*;
  import lmk_att_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            start_i,
    input logic                            next_gap_i,
    input logic                            gap_i,
    input logic                            issuing_i,
    input logic                            item1_valid_i,
    input logic                            item2_valid_i,
    input slip_hist_t [      NUM_PAIR-1:0] history_i,
    input slip_hist_t                      history_read_i,
    input slip_hist_t                      history2_i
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

  // MUTATED FLAG
  // The copy leaves reset set, and the flag tells whether a walk has started since.
  logic shadow_q;
  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= 1'b1;
      loaded_q <= 1'b0;
    end else if (start_i) begin
      shadow_q <= next_gap_i;
      loaded_q <= 1'b1;
    end
  end

  logic history_valid;

  always_comb begin
    history_valid = 1'b0;
    for (int p = 0; p < NUM_PAIR; p++) begin
      history_valid |= history_i[p].valid;
    end
  end

  // The walk reads the flag only beside a valid slip history, which no pair has before the first
  // walk, so equal flags from then on give equal results.
  always_comb begin
    if (rst_ni) begin
      p_gap: assert (!loaded_q || (shadow_q == gap_i));
      l_idle: assert (loaded_q || !(issuing_i || item1_valid_i || item2_valid_i || history_valid ||
                                    history_read_i.valid || history2_i.valid));
    end
  end

endmodule

module lmk_att_walk_gap_bind;
  bind lmk_att_walk lmk_att_walk_gap_equiv u_gap_equiv (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .next_gap_i    (gap),
      .gap_i         (gap_q),
      .issuing_i     (issuing_q),
      .item1_valid_i (item1_q.valid),
      .item2_valid_i (item2_q.valid),
      .history_i     (history_q),
      .history_read_i(history_read_q),
      .history2_i    (history2_q)
  );
endmodule
