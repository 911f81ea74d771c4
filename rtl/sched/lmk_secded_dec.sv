// Syndrome decode and single-bit correction of a context codeword.
module lmk_secded_dec
  import lmk_ctx_pkg::*;
  import lmk_sched_pkg::*;
(
    input  logic [CTX_CODE_W-1:0] code_i,
    output logic [CTX_WORD_W-1:0] data_o,
    output logic                  corrected_o,
    output logic                  uncorrectable_o
);

  `include "lmk_assert.svh"

  logic [ CTX_WORD_W-1:0] data;
  logic [CTX_CHECK_W-1:0] check;
  logic [CTX_CHECK_W-1:0] expected;
  logic [CTX_CHECK_W-1:0] syndrome;
  logic [ CTX_WORD_W-1:0] flip;
  logic                   check_bit_error;

  assign data  = code_i[CTX_WORD_W-1:0];
  assign check = code_i[CTX_CODE_W-1:CTX_WORD_W];

  lmk_secded_enc u_enc (
      .data_i (data),
      .check_o(expected)
  );

  assign syndrome = check ^ expected;

  // DATA COLUMN MATCH
  always_comb begin
    for (int column = 0; column < CTX_WORD_W; column++) begin
      logic [CTX_CHECK_W-1:0] pattern;
      for (int row = 0; row < CTX_CHECK_W; row++) begin
        pattern[row] = SECDED_ROWS[row][column];
      end
      flip[column] = (syndrome == pattern);
    end
  end

  assign check_bit_error = ($countones(syndrome) == 1);

  assign data_o = data ^ flip;
  assign corrected_o = (|flip) || check_bit_error;
  assign uncorrectable_o = (syndrome != '0) && !corrected_o;

endmodule
