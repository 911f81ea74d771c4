// Aiding intake with a free stream, free slot state and a drain port that follows the loops' ready rule.
module lmk_aid_formal
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
#(
    parameter int unsigned DRAIN_WAIT = 1,  // AID_DRAIN_WAIT of the loop section
    parameter int unsigned HEAD_WAIT = 8
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                tvalid_i,
    input logic [63:0]                         tdata_i,
    input logic                                tlast_i,
    input slot_status_t [NUM_SLOT-1:0]         slot_status_i,
    input logic         [NUM_SLOT-1:0]         slot_rate_hw_i,
    input logic                                init_done_i,
    input logic                                wr_ready_i,
    input aid_clear_t                          clear_i,
    input logic                                choose_i
);

  `include "lmk_assert.svh"

  // UNIT
  logic                                 tready;
  aid_wr_t                              wr;
  logic [NUM_SLOT-1:0][AID_GEN_W-1:0]   gen;
  aid_status_t                          status;
  logic                                 drop;

  lmk_aid u_aid (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axis_aid_tvalid_i(tvalid_i),
      .s_axis_aid_tready_o(tready),
      .s_axis_aid_tdata_i (tdata_i),
      .s_axis_aid_tlast_i (tlast_i),
      .slot_status_i      (slot_status_i),
      .slot_rate_hw_i     (slot_rate_hw_i),
      .init_done_i        (init_done_i),
      .wr_o               (wr),
      .wr_ready_i         (wr_ready_i),
      .gen_o              (gen),
      .clear_i            (clear_i),
      .status_o           (status),
      .drop_o             (drop)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (!rst_ni) begin
      assert (!tready);
    end
  end

  // ASSUMPTIONS
  // The stream master holds a beat until it is taken, the loops keep init-done once raised, and
  // the drain port's ready is never low for more than DRAIN_WAIT cycles in a row.
  localparam int unsigned LOW_W = $clog2(DRAIN_WAIT + 2);

  logic             beat_waits_q;
  logic [63:0]      tdata_q;
  logic             tlast_q;
  logic             init_done_q;
  logic [LOW_W-1:0] ready_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_waits_q <= 1'b0;
      tdata_q      <= '0;
      tlast_q      <= 1'b0;
      init_done_q  <= 1'b0;
      ready_low_q  <= '0;
    end else begin
      beat_waits_q <= tvalid_i && !tready;
      tdata_q      <= tdata_i;
      tlast_q      <= tlast_i;
      init_done_q  <= init_done_i;
      ready_low_q  <= wr_ready_i ? '0 : ready_low_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!beat_waits_q || (tvalid_i && (tdata_i == tdata_q) && (tlast_i == tlast_q)));
      assume (!init_done_q || init_done_i);
      assume (wr_ready_i || (ready_low_q < LOW_W'(DRAIN_WAIT)));
    end
  end

  // CHECKS
  lmk_aid_check #(
      .DRAIN_WAIT(DRAIN_WAIT),
      .HEAD_WAIT (HEAD_WAIT)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tvalid_i      (tvalid_i),
      .tready_i      (tready),
      .tdata_i       (tdata_i),
      .tlast_i       (tlast_i),
      .slot_status_i (slot_status_i),
      .slot_rate_hw_i(slot_rate_hw_i),
      .init_done_i   (init_done_i),
      .wr_i          (wr),
      .wr_ready_i    (wr_ready_i),
      .gen_i         (gen),
      .level_i       (status.level),
      .choose_i      (choose_i)
  );

endmodule
