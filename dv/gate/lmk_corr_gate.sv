// Routed correlator engine under the name and parameter that the engine's testbench expects.
module lmk_corr
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_corr_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  sched_time_t                time_i,
    input  ring_bus_t   [NUM_RING-1:0] bus_i,
    input  logic        [  TIME_W-1:0] sample_count_i,
    input  ctx_load_t                  load_i,
    output ctx_store_t                 store_o,
    output cgen_req_t                  cgen_req_o,
    input  logic                       cgen_gnt_i,
    input  cgen_rsp_t                  cgen_rsp_i,
    input  tic_t                       tic_i,
    output dump_t                      dump_o,
    input  logic                       dump_ready_i,
    output latch_t                     latch_o,
    input  logic                       latch_ready_i
);

  // The engine's logic takes no parameter, so one routed netlist serves every ENGINE.
  lmk_corr_routed u_routed (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .bus_i         (bus_i),
      .sample_count_i(sample_count_i),
      .load_i        (load_i),
      .store_o       (store_o),
      .cgen_req_o    (cgen_req_o),
      .cgen_gnt_i    (cgen_gnt_i),
      .cgen_rsp_i    (cgen_rsp_i),
      .tic_i         (tic_i),
      .dump_o        (dump_o),
      .dump_ready_i  (dump_ready_i),
      .latch_o       (latch_o),
      .latch_ready_i (latch_ready_i)
  );

endmodule
