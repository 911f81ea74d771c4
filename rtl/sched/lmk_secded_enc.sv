// Check bits of the (72,64) context word code.
module lmk_secded_enc
  import lmk_ctx_pkg::*;
  import lmk_sched_pkg::*;
(
    input  logic [ CTX_WORD_W-1:0] data_i,
    output logic [CTX_CHECK_W-1:0] check_o
);

  `include "lmk_assert.svh"

  always_comb begin
    for (int row = 0; row < CTX_CHECK_W; row++) begin
      check_o[row] = ^(data_i & SECDED_ROWS[row]);
    end
  end

endmodule
