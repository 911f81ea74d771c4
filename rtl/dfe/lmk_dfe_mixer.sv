// Phase accumulator, quarter-wave sine table and complex mixer of one band.
module lmk_dfe_mixer #(
    parameter int unsigned IN_W  = 6,
    parameter int unsigned OUT_W = 13
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,  // one cycle after the strobe
    input  logic signed [ IN_W-1:0] i_i,
    input  logic signed [ IN_W-1:0] q_i,
    input  logic        [     31:0] fcw_i,
    output logic                    valid_o,
    output logic signed [OUT_W-1:0] i_o,
    output logic signed [OUT_W-1:0] q_o
);

  `include "lmk_assert.svh"

  localparam int unsigned INDEX_W = 6;
  localparam int unsigned QUARTER_W = 4;
  localparam int unsigned TRIG_W = 8;

  // QUARTER WAVE
  function automatic logic [TRIG_W-2:0] quarter(input logic [QUARTER_W:0] k);
    unique case (k)
      5'd0:    quarter = 7'd127;
      5'd1:    quarter = 7'd126;
      5'd2:    quarter = 7'd125;
      5'd3:    quarter = 7'd122;
      5'd4:    quarter = 7'd117;
      5'd5:    quarter = 7'd112;
      5'd6:    quarter = 7'd106;
      5'd7:    quarter = 7'd98;
      5'd8:    quarter = 7'd90;
      5'd9:    quarter = 7'd81;
      5'd10:   quarter = 7'd71;
      5'd11:   quarter = 7'd60;
      5'd12:   quarter = 7'd49;
      5'd13:   quarter = 7'd37;
      5'd14:   quarter = 7'd25;
      5'd15:   quarter = 7'd12;
      default: quarter = 7'd0;
    endcase
  endfunction

  // PHASE ACCUMULATOR
  logic [       31:0] phase_q;
  logic [INDEX_W-1:0] index;

  assign index = phase_q[31:32-INDEX_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (valid_i) begin
      phase_q <= phase_q + fcw_i;
    end
  end

  // TABLE
  // The index folds into the first quadrant as k mod 16. Entry 16 of the quarter wave is
  // reached through 16 - 0, which the five-bit argument keeps apart from entry 0.
  logic        [QUARTER_W-1:0] offset;
  logic        [          1:0] quadrant;
  logic        [   TRIG_W-2:0] cos_mag;
  logic        [   TRIG_W-2:0] sin_mag;
  logic signed [   TRIG_W-1:0] cos_d;
  logic signed [   TRIG_W-1:0] sin_d;
  logic signed [   TRIG_W-1:0] cos_q;
  logic signed [   TRIG_W-1:0] sin_q;
  logic signed [     IN_W-1:0] i_q;
  logic signed [     IN_W-1:0] q_q;
  logic                        valid_q;

  assign offset   = index[QUARTER_W-1:0];
  assign quadrant = index[INDEX_W-1:QUARTER_W];
  assign cos_mag  = quarter({1'b0, offset});
  assign sin_mag  = quarter(5'd16 - {1'b0, offset});

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cos_d = $signed({1'b0, cos_mag});
        sin_d = $signed({1'b0, sin_mag});
      end
      2'd1: begin
        cos_d = -$signed({1'b0, sin_mag});
        sin_d = $signed({1'b0, cos_mag});
      end
      2'd2: begin
        cos_d = -$signed({1'b0, cos_mag});
        sin_d = -$signed({1'b0, sin_mag});
      end
      default: begin
        cos_d = $signed({1'b0, sin_mag});
        sin_d = -$signed({1'b0, cos_mag});
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cos_q   <= '0;
      sin_q   <= '0;
      i_q     <= '0;
      q_q     <= '0;
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        cos_q <= cos_d;
        sin_q <= sin_d;
        i_q   <= i_i;
        q_q   <= q_i;
      end
    end
  end

  // ROTATION BY EXP(-J PHASE)
  // Operands are widened first because a cast does not widen the product inside it in every tool.
  logic signed [OUT_W-1:0] i_wide;
  logic signed [OUT_W-1:0] q_wide;
  logic signed [OUT_W-1:0] cos_wide;
  logic signed [OUT_W-1:0] sin_wide;
  logic signed [OUT_W-1:0] i_d;
  logic signed [OUT_W-1:0] q_d;

  assign i_wide   = OUT_W'(i_q);
  assign q_wide   = OUT_W'(q_q);
  assign cos_wide = OUT_W'(cos_q);
  assign sin_wide = OUT_W'(sin_q);
  assign i_d      = i_wide * cos_wide + q_wide * sin_wide;
  assign q_d      = q_wide * cos_wide - i_wide * sin_wide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_o     <= '0;
      q_o     <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_q;
      if (valid_q) begin
        i_o <= i_d;
        q_o <= q_d;
      end
    end
  end

endmodule
