// Totals and partials of the four slots of an engine.
module lmk_corr_acc
  import lmk_pkg::*;
  import lmk_corr_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic         [PHASE_W-1:0] set_i,     // read by the assertions only
    input  logic                       advance_i, // the set steps by one on this edge
    input  logic                       clear_i,   // discard the set
    /* verilator lint_off UNUSEDSIGNAL */
    input  corr_acc_ev_t               ev_i,      // the dump itself is taken by the engine
    /* verilator lint_on UNUSEDSIGNAL */
    input  corr_rot_t    [        1:0] rot_i,        // lanes of the next cycle
    input  logic         [        1:0] integrate_i,  // the lanes of rot_i integrate
    output epl_t                       total_o,      // totals so far at the epoch sample
    output epl_t                       partial_o     // partial at the epoch sample
);

  `include "lmk_assert.svh"

  localparam int unsigned TERM_W = ROT_W + 1;
  localparam int unsigned BOTH_W = TERM_W + 1;  // sum of both lane terms

  typedef struct packed {
    logic signed [TERM_W-1:0] e_i;
    logic signed [TERM_W-1:0] e_q;
    logic signed [TERM_W-1:0] p_i;
    logic signed [TERM_W-1:0] p_q;
    logic signed [TERM_W-1:0] l_i;
    logic signed [TERM_W-1:0] l_q;
  } term_t;

  typedef struct packed {
    logic signed [BOTH_W-1:0] e_i;
    logic signed [BOTH_W-1:0] e_q;
    logic signed [BOTH_W-1:0] p_i;
    logic signed [BOTH_W-1:0] p_q;
    logic signed [BOTH_W-1:0] l_i;
    logic signed [BOTH_W-1:0] l_q;
  } pair_t;

  // SETS
  // Entry 0 holds the active set, and entry k the set k after it. The entries turn by one when the
  // set advances, so no read or write selects by the set number, whose fan-out would be wide.
  epl_t  [NUM_PHASE-1:0] total_q;
  epl_t  [NUM_PHASE-1:0] total_d;
  epl_t  [NUM_PHASE-1:0] total_new;
  epl_t  [NUM_PHASE-1:0] partial_q;
  epl_t  [NUM_PHASE-1:0] partial_d;
  epl_t  [NUM_PHASE-1:0] partial_new;
  term_t [          1:0] term;
  pair_t                 pair;
  term_t [          1:0] term_q;
  pair_t                 pair_q;
  epl_t  [          1:0] term_wide;
  epl_t                  pair_wide;
  epl_t                  base;
  epl_t                  after_first;
  epl_t                  pair_sum;
  epl_t                  snapshot;

  function automatic logic signed [TERM_W-1:0] signed_term(input logic signed [ROT_W-1:0] value,
                                                           input logic negate, input logic enable);
    logic signed [TERM_W-1:0] wide;
    wide = TERM_W'(value);
    if (!enable) begin
      return '0;
    end
    return negate ? -wide : wide;
  endfunction

  // LANE TERMS
  // The signed terms of both lanes and their sum are formed a cycle ahead of the accumulator, so
  // its own cycle holds a single 32-bit add.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      term[lane].e_i = signed_term(rot_i[lane].i, rot_i[lane].neg_e, integrate_i[lane]);
      term[lane].e_q = signed_term(rot_i[lane].q, rot_i[lane].neg_e, integrate_i[lane]);
      term[lane].p_i = signed_term(rot_i[lane].i, rot_i[lane].neg_p, integrate_i[lane]);
      term[lane].p_q = signed_term(rot_i[lane].q, rot_i[lane].neg_p, integrate_i[lane]);
      term[lane].l_i = signed_term(rot_i[lane].i, rot_i[lane].neg_l, integrate_i[lane]);
      term[lane].l_q = signed_term(rot_i[lane].q, rot_i[lane].neg_l, integrate_i[lane]);
    end
    pair.e_i = BOTH_W'(term[0].e_i) + BOTH_W'(term[1].e_i);
    pair.e_q = BOTH_W'(term[0].e_q) + BOTH_W'(term[1].e_q);
    pair.p_i = BOTH_W'(term[0].p_i) + BOTH_W'(term[1].p_i);
    pair.p_q = BOTH_W'(term[0].p_q) + BOTH_W'(term[1].p_q);
    pair.l_i = BOTH_W'(term[0].l_i) + BOTH_W'(term[1].l_i);
    pair.l_q = BOTH_W'(term[0].l_q) + BOTH_W'(term[1].l_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q <= '0;
      pair_q <= '0;
    end else begin
      term_q <= term;
      pair_q <= pair;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      term_wide[lane].e_i = ACC_W'(term_q[lane].e_i);
      term_wide[lane].e_q = ACC_W'(term_q[lane].e_q);
      term_wide[lane].p_i = ACC_W'(term_q[lane].p_i);
      term_wide[lane].p_q = ACC_W'(term_q[lane].p_q);
      term_wide[lane].l_i = ACC_W'(term_q[lane].l_i);
      term_wide[lane].l_q = ACC_W'(term_q[lane].l_q);
    end
    pair_wide.e_i = ACC_W'(pair_q.e_i);
    pair_wide.e_q = ACC_W'(pair_q.e_q);
    pair_wide.p_i = ACC_W'(pair_q.p_i);
    pair_wide.p_q = ACC_W'(pair_q.p_q);
    pair_wide.l_i = ACC_W'(pair_q.l_i);
    pair_wide.l_q = ACC_W'(pair_q.l_q);
  end

  // ACCUMULATE
  // A restart on lane 1 keeps only the lane 1 term, and the snapshot of a lane 1 epoch is formed
  // beside the sum.
  logic restart0;
  logic restart1;

  assign restart0 = ev_i.valid && ev_i.restart && !ev_i.lane;
  assign restart1 = ev_i.valid && ev_i.restart && ev_i.lane;

  always_comb begin
    base = restart0 ? '0 : total_q[0];
    after_first.e_i = base.e_i + term_wide[0].e_i;
    after_first.e_q = base.e_q + term_wide[0].e_q;
    after_first.p_i = base.p_i + term_wide[0].p_i;
    after_first.p_q = base.p_q + term_wide[0].p_q;
    after_first.l_i = base.l_i + term_wide[0].l_i;
    after_first.l_q = base.l_q + term_wide[0].l_q;
    pair_sum.e_i = base.e_i + pair_wide.e_i;
    pair_sum.e_q = base.e_q + pair_wide.e_q;
    pair_sum.p_i = base.p_i + pair_wide.p_i;
    pair_sum.p_q = base.p_q + pair_wide.p_q;
    pair_sum.l_i = base.l_i + pair_wide.l_i;
    pair_sum.l_q = base.l_q + pair_wide.l_q;
    snapshot = ev_i.lane ? after_first : total_q[0];

    total_new = total_q;
    partial_new = partial_q;
    total_new[0] = restart1 ? term_wide[1] : pair_sum;
    if (ev_i.valid && ev_i.take_partial) begin
      partial_new[0] = snapshot;
    end
    if (clear_i) begin
      total_new[0]   = '0;
      partial_new[0] = '0;
    end

    for (int k = 0; k < NUM_PHASE; k++) begin
      total_d[k]   = advance_i ? total_new[(k+1)%NUM_PHASE] : total_new[k];
      partial_d[k] = advance_i ? partial_new[(k+1)%NUM_PHASE] : partial_new[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q   <= '0;
      partial_q <= '0;
    end else begin
      total_q   <= total_d;
      partial_q <= partial_d;
    end
  end

  assign total_o   = snapshot;
  assign partial_o = (ev_i.valid && ev_i.take_partial) ? snapshot : partial_q[0];

  `LMK_ASSERT(acc_set_steps, set_i == PHASE_W'($past(set_i) + $past(advance_i)), clk_i, rst_ni)
  `LMK_ASSERT(acc_clear_idle, clear_i |-> !(ev_i.valid || (|ev_i.integrate)), clk_i, rst_ni)

endmodule
