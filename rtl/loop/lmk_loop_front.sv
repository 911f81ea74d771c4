// Split-bit combining and normalization of one dump's correlator values.
module lmk_loop_front
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input logic clk_i,
    input epl_t sums_i,
    input epl_t part_i,
    input logic partial_valid_i,
    output logic signed [2:0][NORM_W-1:0] norm_i_o,  // early, prompt, late after normalization
    output logic signed [2:0][NORM_W-1:0] norm_q_o,
    output logic [SHIFT_W-1:0] prompt_shift_o,
    output logic pair_zero_o  // early and late all zero
);

  localparam int unsigned TAP_E = 0;
  localparam int unsigned TAP_P = 1;
  localparam int unsigned TAP_L = 2;

  logic signed [        2:0][COMB_W-1:0] comb_i_q;
  logic signed [        2:0][COMB_W-1:0] comb_q_q;
  logic signed [        2:0][COMB_W-1:0] held_i_q;
  logic signed [        2:0][COMB_W-1:0] held_q_q;
  logic        [SHIFT_W-1:0]             pair_shift_q;
  logic        [SHIFT_W-1:0]             prompt_shift_q;
  logic signed [        2:0][NORM_W-1:0] norm_i_q;
  logic signed [        2:0][NORM_W-1:0] norm_q_q;

  // PIECES
  logic signed [        2:0][ ACC_W-1:0] second_i;
  logic signed [        2:0][ ACC_W-1:0] twice_i;
  logic signed [        2:0][ ACC_W-1:0] twice_q;
  logic signed [        2:0][ ACC_W-1:0] total_i;
  logic signed [        2:0][ ACC_W-1:0] total_q;
  logic signed [        2:0][ ACC_W-1:0] partial_i;
  logic signed [        2:0][ ACC_W-1:0] partial_q;
  logic                                  agree;

  assign total_i   = {sums_i.l_i, sums_i.p_i, sums_i.e_i};
  assign total_q   = {sums_i.l_q, sums_i.p_q, sums_i.e_q};
  assign partial_i = {part_i.l_i, part_i.p_i, part_i.e_i};
  assign partial_q = {part_i.l_q, part_i.p_q, part_i.e_q};

  // The sum of the two pieces is the total, and their difference is twice the partial less the
  // total, so both are formed beside the sign test instead of after it.
  always_comb begin
    for (int tap = 0; tap < 3; tap++) begin
      second_i[tap] = total_i[tap] - partial_i[tap];
      twice_i[tap]  = (partial_i[tap] <<< 1) - total_i[tap];
      twice_q[tap]  = (partial_q[tap] <<< 1) - total_q[tap];
    end
  end

  // SIGN AGREEMENT
  assign agree = !partial_valid_i || (partial_i[TAP_P][ACC_W-1] == second_i[TAP_P][ACC_W-1]);

  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < 3; tap++) begin
      comb_i_q[tap] <= COMB_W'(agree ? total_i[tap] : twice_i[tap]);
      comb_q_q[tap] <= COMB_W'(agree ? total_q[tap] : twice_q[tap]);
    end
  end

  // SHIFTS
  function automatic logic [MAG_W-1:0] magnitude(input logic signed [COMB_W-1:0] value);
    return value[COMB_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  function automatic logic [SHIFT_W-1:0] norm_shift(input logic [MAG_W-1:0] bits);
    logic [SHIFT_W-1:0] length;
    length = '0;
    for (int i = 0; i < MAG_W; i++) begin
      if (bits[i]) begin
        length = SHIFT_W'(i + 1);
      end
    end
    return (length > SHIFT_W'(NORM_W - 1)) ? length - SHIFT_W'(NORM_W - 1) : '0;
  endfunction

  logic [MAG_W-1:0] pair_bits;
  logic [MAG_W-1:0] prompt_bits;

  assign pair_bits = magnitude(
      comb_i_q[TAP_E]
  ) | magnitude(
      comb_q_q[TAP_E]
  ) | magnitude(
      comb_i_q[TAP_L]
  ) | magnitude(
      comb_q_q[TAP_L]
  );
  assign prompt_bits = magnitude(comb_i_q[TAP_P]) | magnitude(comb_q_q[TAP_P]);

  always_ff @(posedge clk_i) begin
    held_i_q       <= comb_i_q;
    held_q_q       <= comb_q_q;
    pair_shift_q   <= norm_shift(pair_bits);
    prompt_shift_q <= norm_shift(prompt_bits);
  end

  // NORMALIZED VALUES
  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < 3; tap++) begin
      if (tap == TAP_P) begin
        norm_i_q[tap] <= NORM_W'($signed(held_i_q[tap]) >>> prompt_shift_q);
        norm_q_q[tap] <= NORM_W'($signed(held_q_q[tap]) >>> prompt_shift_q);
      end else begin
        norm_i_q[tap] <= NORM_W'($signed(held_i_q[tap]) >>> pair_shift_q);
        norm_q_q[tap] <= NORM_W'($signed(held_q_q[tap]) >>> pair_shift_q);
      end
    end
  end

  assign norm_i_o = norm_i_q;
  assign norm_q_o = norm_q_q;
  assign prompt_shift_o = prompt_shift_q;
  assign pair_zero_o = (norm_i_q[TAP_E] == '0) && (norm_q_q[TAP_E] == '0)
                    && (norm_i_q[TAP_L] == '0) && (norm_q_q[TAP_L] == '0);

endmodule
