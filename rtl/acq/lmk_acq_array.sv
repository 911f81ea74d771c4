// 128 complex lag accumulators with their holding registers.
module lmk_acq_array
  import lmk_acq_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,    // zero the accumulators
    input  logic                     valid_i,
    input  logic                     dump_i,     // last sample of a coherent period
    input  logic signed [ ROT_W-1:0] x_i_i,
    input  logic signed [ ROT_W-1:0] x_q_i,
    input  logic signed [ ROT_W-1:0] neg_x_i_i,
    input  logic signed [ ROT_W-1:0] neg_x_q_i,
    input  logic        [  LAGS-1:0] replica_i,  // code bit of each lag
    input  logic                     shift_i,    // move the holding registers down one lag
    output logic signed [CORR_W-1:0] head_i_o,   // holding register of lag 0
    output logic signed [CORR_W-1:0] head_q_o
);

  `include "lmk_assert.svh"

  // The accumulators and holding registers are data only. The accumulators are cleared at the
  // start of a search and the holding registers are written before the squarer reads them.
  logic signed [LAGS-1:0][CORR_W-1:0] acc_i_q;
  logic signed [LAGS-1:0][CORR_W-1:0] acc_q_q;
  logic signed [LAGS-1:0][CORR_W-1:0] hold_i_q;
  logic signed [LAGS-1:0][CORR_W-1:0] hold_q_q;

  for (genvar lag = 0; lag < LAGS; lag++) begin : g_lag
    logic signed [CORR_W-1:0] sum_i;
    logic signed [CORR_W-1:0] sum_q;

    // Code bit 1 counts -1
    assign sum_i = acc_i_q[lag] + CORR_W'(replica_i[lag] ? neg_x_i_i : x_i_i);
    assign sum_q = acc_q_q[lag] + CORR_W'(replica_i[lag] ? neg_x_q_i : x_q_i);

    always_ff @(posedge clk_i) begin
      if (clear_i || (valid_i && dump_i)) begin
        acc_i_q[lag] <= '0;
        acc_q_q[lag] <= '0;
      end else if (valid_i) begin
        acc_i_q[lag] <= sum_i;
        acc_q_q[lag] <= sum_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i && dump_i) begin
        hold_i_q[lag] <= sum_i;
        hold_q_q[lag] <= sum_q;
      end else if (shift_i) begin
        hold_i_q[lag] <= lag == LAGS - 1 ? '0 : hold_i_q[(lag+1)%LAGS];
        hold_q_q[lag] <= lag == LAGS - 1 ? '0 : hold_q_q[(lag+1)%LAGS];
      end
    end
  end

  assign head_i_o = hold_i_q[0];
  assign head_q_o = hold_q_q[0];

  // ASSERTIONS
  `LMK_ASSERT(a_dump_not_sweeping, !(valid_i && dump_i && shift_i), clk_i, rst_ni)
  `LMK_ASSERT(a_clear_idle, clear_i |-> !valid_i, clk_i, rst_ni)

endmodule
