// DC removal of the front end against the rule written with the shift read at the step.
module lmk_dfe_dc_shift_formal
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         strobe_i,
    input logic         valid_i,
    input logic         enable_i,
    input fe_sample_t   sample_i,
    input dfe_cfg_t     cfg_i,
    input logic         strobe_error_clear_i,
    input sched_time_t  time_i,
    input round_ahead_t round_ahead_i
);

  dfe_status_t             status;
  logic       [GAIN_W-1:0] gain;
  ring_bus_t               gps_bus;
  ring_bus_t               glo_bus;
  logic                    gps_done;
  logic                    glo_done;
  logic      [BLOCK_W-1:0] gps_newest;
  logic      [BLOCK_W-1:0] glo_newest;

  lmk_dfe u_dfe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .strobe_i            (strobe_i),
      .valid_i             (valid_i),
      .enable_i            (enable_i),
      .sample_i            (sample_i),
      .cfg_i               (cfg_i),
      .strobe_error_clear_i(strobe_error_clear_i),
      .status_o            (status),
      .gain_o              (gain),
      .time_i              (time_i),
      .round_ahead_i       (round_ahead_i),
      .gps_bus_o           (gps_bus),
      .glo_bus_o           (glo_bus),
      .gps_done_o          (gps_done),
      .glo_done_o          (glo_done),
      .gps_newest_o        (gps_newest),
      .glo_newest_o        (glo_newest)
  );

  // RULE WITH THE SHIFT OF THE STEP
  logic               restart;
  logic signed  [3:0] raw     [2];
  logic signed  [5:0] clean   [2];
  logic signed [21:0] acc_next[2];

  assign raw[0]  = u_dfe.sample_q.i;
  assign raw[1]  = u_dfe.sample_q.q;
  assign restart = (cfg_i.dc_shift == '0) || (cfg_i.dc_shift != u_dfe.dc_shift_q);

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      clean[r]    = restart ? 6'(raw[r]) : 6'(raw[r]) - 6'(u_dfe.dc_acc_q[r] >>> cfg_i.dc_shift);
      acc_next[r] = restart ? '0 : u_dfe.dc_acc_q[r] + 22'(clean[r]);
    end
  end

  // Every state is checked, reachable or not, so the proof needs no reset.
  always_comb begin
    p_clean: assert (u_dfe.clean[0] == clean[0] && u_dfe.clean[1] == clean[1]);
    p_acc: assert (u_dfe.dc_acc_d[0] == acc_next[0] && u_dfe.dc_acc_d[1] == acc_next[1]);
  end

endmodule
