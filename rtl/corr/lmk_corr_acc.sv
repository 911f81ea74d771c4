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
    input  corr_rot_t    [        1:0] rot_i,
    output epl_t                       total_o,   // totals so far at the epoch sample
    output epl_t                       partial_o  // partial at the epoch sample
);

  `include "lmk_assert.svh"

  localparam int unsigned TERM_W = ROT_W + 1;

  // SETS
  // Entry 0 holds the active set, and entry k the set k after it. The entries turn by one when the
  // set advances, so no read or write selects by the set number, whose fan-out would be wide.
  epl_t [NUM_PHASE-1:0] total_q;
  epl_t [NUM_PHASE-1:0] total_d;
  epl_t [NUM_PHASE-1:0] total_new;
  epl_t [NUM_PHASE-1:0] partial_q;
  epl_t [NUM_PHASE-1:0] partial_d;
  epl_t [NUM_PHASE-1:0] partial_new;
  epl_t [          1:0] term;
  epl_t                 base;
  epl_t                 after_first;
  epl_t                 pair_sum;
  epl_t                 snapshot;

  function automatic logic signed [ACC_W-1:0] signed_term(input logic signed [ROT_W-1:0] value,
                                                          input logic negate, input logic enable);
    logic signed [TERM_W-1:0] wide;
    wide = TERM_W'(value);
    if (!enable) begin
      return '0;
    end
    return negate ? ACC_W'(-wide) : ACC_W'(wide);
  endfunction

  // LANE TERMS
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      term[lane].e_i = signed_term(rot_i[lane].i, rot_i[lane].neg_e, ev_i.integrate[lane]);
      term[lane].e_q = signed_term(rot_i[lane].q, rot_i[lane].neg_e, ev_i.integrate[lane]);
      term[lane].p_i = signed_term(rot_i[lane].i, rot_i[lane].neg_p, ev_i.integrate[lane]);
      term[lane].p_q = signed_term(rot_i[lane].q, rot_i[lane].neg_p, ev_i.integrate[lane]);
      term[lane].l_i = signed_term(rot_i[lane].i, rot_i[lane].neg_l, ev_i.integrate[lane]);
      term[lane].l_q = signed_term(rot_i[lane].q, rot_i[lane].neg_l, ev_i.integrate[lane]);
    end
  end

  // ACCUMULATE
  // Both lane terms are added to the base as one sum of three, which synthesis builds as one
  // carry-save step and one carry network. A restart on lane 1 keeps only the lane 1 term, and the
  // snapshot of a lane 1 epoch is formed beside it.
  logic restart0;
  logic restart1;

  assign restart0 = ev_i.valid && ev_i.restart && !ev_i.lane;
  assign restart1 = ev_i.valid && ev_i.restart && ev_i.lane;

  always_comb begin
    base = restart0 ? '0 : total_q[0];
    after_first.e_i = base.e_i + term[0].e_i;
    after_first.e_q = base.e_q + term[0].e_q;
    after_first.p_i = base.p_i + term[0].p_i;
    after_first.p_q = base.p_q + term[0].p_q;
    after_first.l_i = base.l_i + term[0].l_i;
    after_first.l_q = base.l_q + term[0].l_q;
    pair_sum.e_i = base.e_i + term[0].e_i + term[1].e_i;
    pair_sum.e_q = base.e_q + term[0].e_q + term[1].e_q;
    pair_sum.p_i = base.p_i + term[0].p_i + term[1].p_i;
    pair_sum.p_q = base.p_q + term[0].p_q + term[1].p_q;
    pair_sum.l_i = base.l_i + term[0].l_i + term[1].l_i;
    pair_sum.l_q = base.l_q + term[0].l_q + term[1].l_q;
    snapshot = ev_i.lane ? after_first : total_q[0];

    total_new = total_q;
    partial_new = partial_q;
    total_new[0] = restart1 ? term[1] : pair_sum;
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
