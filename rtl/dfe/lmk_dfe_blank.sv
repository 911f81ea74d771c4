// Pulse blanker with a look-ahead of eight input samples and a blanked-sample count.
module lmk_dfe_blank
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
#(
    parameter int unsigned CLEAN_W = 6
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,       // one cycle after the strobe
    input  logic signed [      CLEAN_W-1:0] i_i,
    input  logic signed [      CLEAN_W-1:0] q_i,
    input  fe_sample_t                      raw_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dfe_cfg_t                        cfg_i,         // blanker fields only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            valid_o,
    output logic                            blank_o,
    output logic signed [      CLEAN_W-1:0] i_o,
    output logic signed [      CLEAN_W-1:0] q_o,
    output logic                            agc_count_o,   // the histogram takes agc_sample_o
    output fe_sample_t                      agc_sample_o,
    output logic        [BLANK_COUNT_W-1:0] count_o
);

  `include "lmk_assert.svh"

  localparam int unsigned AHEAD = DFE_LOOKAHEAD;
  localparam int unsigned WINDOW_BASE = 8;
  localparam int unsigned WINDOW_W = WINDOW_BASE + 16;
  localparam int unsigned MAG_W = CLEAN_W - 1;
  localparam logic [BLANK_COUNT_W-1:0] COUNT_MAX = '1;

  // HITS
  function automatic logic [MAG_W:0] magnitude(input logic signed [CLEAN_W-1:0] value);
    return value[CLEAN_W-1] ? (MAG_W + 1)'(-value) : (MAG_W + 1)'(value);
  endfunction

  logic hit;

  assign hit = (magnitude(
      i_i
  ) >= (MAG_W + 1)'(cfg_i.blank_threshold)) || (magnitude(
      q_i
  ) >= (MAG_W + 1)'(cfg_i.blank_threshold));

  // LOOK-AHEAD
  // Entry AHEAD - 1 is the oldest sample, the one released at this step. The line starts with
  // zero samples, no hits, which are released ahead of sample 0.
  typedef struct packed {
    logic                      hit;
    logic signed [CLEAN_W-1:0] i;
    logic signed [CLEAN_W-1:0] q;
    fe_sample_t                raw;
  } entry_t;

  entry_t line_q[AHEAD];
  logic release_now;

  assign release_now = valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < AHEAD; e++) begin
        line_q[e] <= '0;
      end
    end else if (valid_i) begin
      line_q[0] <= '{hit: hit, i: i_i, q: q_i, raw: raw_i};
      for (int e = 1; e < AHEAD; e++) begin
        line_q[e] <= line_q[e-1];
      end
    end
  end

  // BLANK DECISION
  logic [AHEAD:0] ahead_hits;  // bit j: released sample + j is a hit
  logic [    3:0] pre;
  logic           ahead_hit;
  logic [    7:0] extend_q;
  logic           blank;

  always_comb begin
    for (int j = 0; j < AHEAD; j++) begin
      ahead_hits[j] = line_q[AHEAD-1-j].hit;
    end
    ahead_hits[AHEAD] = hit;
    pre = (cfg_i.blank_pre > 4'(AHEAD)) ? 4'(AHEAD) : cfg_i.blank_pre;
    ahead_hit = 1'b0;
    for (int j = 0; j <= AHEAD; j++) begin
      if (4'(j) <= pre && ahead_hits[j]) ahead_hit = 1'b1;
    end
  end

  // The zero samples ahead of sample 0 are never blanked, though a hit may already lie in reach.
  localparam int unsigned LEAD_W = $clog2(AHEAD + 1);

  logic [LEAD_W-1:0] lead_q;
  logic              primed;

  assign primed = lead_q == LEAD_W'(AHEAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
    end else if (valid_i && !primed) begin
      lead_q <= lead_q + 1'b1;
    end
  end

  assign blank = cfg_i.blank_enable && primed && (ahead_hit || (extend_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extend_q <= '0;
    end else if (release_now) begin
      if (line_q[AHEAD-1].hit) begin
        extend_q <= cfg_i.blank_post;
      end else if (extend_q != '0) begin
        extend_q <= extend_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      blank_o <= 1'b0;
      i_o     <= '0;
      q_o     <= '0;
    end else begin
      valid_o <= release_now;
      if (release_now) begin
        blank_o <= blank;
        i_o     <= blank ? '0 : line_q[AHEAD-1].i;
        q_o     <= blank ? '0 : line_q[AHEAD-1].q;
      end
    end
  end

  // HISTOGRAM INPUT
  // While the blanker is on the histogram follows the released sample, so that blanked samples
  // can be left out.
  always_comb begin
    if (cfg_i.blank_enable) begin
      agc_sample_o = line_q[AHEAD-1].raw;
      agc_count_o  = release_now && !blank;
    end else begin
      agc_sample_o = raw_i;
      agc_count_o  = 1'b1;
    end
  end

  // BLANKED COUNT
  // The counter keeps a flag for each WINDOW, set once it has reached that window's last step, so
  // the register field, which arrives from across the die, only selects a flag. The field is still
  // read at every step, and a new WINDOW applies to the running window.
  localparam int unsigned FIELD_W = $bits(cfg_i.blank_window);
  localparam int unsigned WINDOWS = 2 ** FIELD_W;

  function automatic logic [WINDOW_W-1:0] last_step(input logic [FIELD_W-1:0] window);
    return (WINDOW_W'(1 << WINDOW_BASE) << window) - 1'b1;
  endfunction

  logic [     WINDOW_W-1:0] window_count_q;
  logic [     WINDOW_W-1:0] window_next;
  logic [      WINDOWS-1:0] window_full_q;  // bit w: the count has reached last_step(w)
  logic [      WINDOWS-1:0] window_full_d;
  logic                     window_end;
  logic [BLANK_COUNT_W-1:0] blanked_q;
  logic [BLANK_COUNT_W-1:0] blanked_d;
  logic [BLANK_COUNT_W-1:0] count_q;

  assign window_next = window_count_q + 1'b1;
  assign window_end  = valid_i && window_full_q[cfg_i.blank_window];
  assign blanked_d   = (release_now && blank && (blanked_q != COUNT_MAX)) ? blanked_q + 1'b1
      : blanked_q;

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      window_full_d[w] = window_next >= last_step(FIELD_W'(w));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
      window_full_q  <= '0;
      blanked_q      <= '0;
      count_q        <= '0;
    end else if (valid_i) begin
      window_count_q <= window_end ? '0 : window_next;
      window_full_q  <= window_end ? '0 : window_full_d;
      blanked_q      <= window_end ? '0 : blanked_d;
      if (window_end) begin
        count_q <= blanked_d;
      end
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
  `LMK_ASSERT(LeadBounded, lead_q <= LEAD_W'(AHEAD), clk_i, rst_ni)
  `LMK_ASSERT(BlankedZero, (valid_o && blank_o) |-> (i_o == '0 && q_o == '0), clk_i, rst_ni)
  `LMK_ASSERT(ReleaseOnStrobe, valid_o |-> $past(valid_i), clk_i, rst_ni)
  `LMK_ASSERT(WindowEndOnField, valid_i |-> (window_end == (window_count_q >= last_step(
              cfg_i.blank_window))), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(OutputKnown, {valid_o, blank_o, i_o, q_o, count_o}, clk_i, rst_ni)
  `LMK_COVER(LongExtension, release_now && extend_q > 8'd200, clk_i, rst_ni)
  `LMK_COVER(CountSaturated, valid_i && blanked_q == COUNT_MAX, clk_i, rst_ni)

endmodule
