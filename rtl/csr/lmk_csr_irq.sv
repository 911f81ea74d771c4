// Sticky interrupt status and the four level interrupt lines.
module lmk_csr_irq
  import lmk_pkg::*;
  import lmk_reg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [IRQ_SOURCES-1:0] set_i,     // one-cycle pulses
    input  logic [IRQ_SOURCES-1:0] clear_i,   // W1C mask, valid for one cycle
    input  logic [IRQ_SOURCES-1:0] enable_i,
    output logic [IRQ_SOURCES-1:0] status_o,
    output logic [    NUM_IRQ-1:0] irq_o
);

  `include "lmk_assert.svh"

  localparam logic [IRQ_SOURCES-1:0] ValidBits = IRQ_SOURCES'(IRQ_VALID_BITS);

  localparam logic [NUM_IRQ-1:0][IRQ_SOURCES-1:0] LineBits = {
    IRQ_SOURCES'(IRQ_LINE3_BITS),
    IRQ_SOURCES'(IRQ_LINE2_BITS),
    IRQ_SOURCES'(IRQ_LINE1_BITS),
    IRQ_SOURCES'(IRQ_LINE0_BITS)
  };

  logic [IRQ_SOURCES-1:0] status_d, status_q;
  logic [NUM_IRQ-1:0] irq_d, irq_q;

  // STATUS
  // A set in the cycle of a clear wins, so no event is lost to a racing W1C.
  assign status_d = ((status_q & ~clear_i) | set_i) & ValidBits;

  // LINES
  always_comb begin
    for (int line = 0; line < NUM_IRQ; line++) begin
      irq_d[line] = |(status_q & enable_i & LineBits[line]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q    <= '0;
    end else begin
      status_q <= status_d;
      irq_q    <= irq_d;
    end
  end

  assign status_o = status_q;
  assign irq_o    = irq_q;

  // ASSERTIONS
  `LMK_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `LMK_ASSERT(a_set_wins, (set_i & ValidBits) != '0 |=> (status_q & $past(set_i)
                          & ValidBits) == ($past(set_i) & ValidBits), clk_i, rst_ni)
  `LMK_ASSERT(a_reserved_zero, (status_q & ~ValidBits) == '0, clk_i, rst_ni)
  `LMK_COVER(c_set_and_clear, (set_i & clear_i) != '0, clk_i, rst_ni)

endmodule
