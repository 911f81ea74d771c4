// Code generator with every port requesting at will, each request held until its grant.
module lmk_cgen_formal
  import lmk_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input cgen_req_t [CGEN_REQ-1:0]   req_i
);

  `include "lmk_assert.svh"

  // UNIT
  logic      [CGEN_REQ-1:0] gnt;
  cgen_rsp_t [CGEN_REQ-1:0] rsp;

  lmk_cgen u_cgen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_i),
      .gnt_o(gnt),
      .rsp_o(rsp)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ASSUMPTIONS
  // A request is held with its payload until granted.
  cgen_req_t [CGEN_REQ-1:0] held_q;
  logic      [CGEN_REQ-1:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '0;
      waiting_q <= '0;
    end else begin
      held_q <= req_i;
      for (int port = 0; port < CGEN_REQ; port++) begin
        waiting_q[port] <= req_i[port].valid && !gnt[port];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int port = 0; port < CGEN_REQ; port++) begin
        assume (!waiting_q[port] || (req_i[port] == held_q[port]));
      end
    end
  end

  // CHECKS
  logic [CGEN_REQ-1:0] req_valid;
  logic [CGEN_REQ-1:0] rsp_valid;

  always_comb begin
    for (int port = 0; port < CGEN_REQ; port++) begin
      req_valid[port] = req_i[port].valid;
      rsp_valid[port] = rsp[port].valid;
    end
  end

  lmk_cgen_check u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid),
      .gnt_i(gnt),
      .rsp_valid_i(rsp_valid)
  );

  // INDUCTION LEMMAS
  // A waiting port is a candidate in every cycle of its wait, so each cycle grants another port
  // between the pointer and it and moves the pointer closer. The pipeline carries each grant to
  // its response.
  localparam int unsigned PORT_W = CGEN_REQ_W;

  logic [CGEN_REQ-1:0] pointer_close;
  logic [3:0]          stage_matches;

  always_comb begin
    for (int port = 0; port < CGEN_REQ; port++) begin
      logic [PORT_W:0] distance;
      distance = (PORT_W'(port) >= u_cgen.pointer_q)
          ? (PORT_W + 1)'(PORT_W'(port) - u_cgen.pointer_q)
          : (PORT_W + 1)'(port + CGEN_REQ) - (PORT_W + 1)'(u_cgen.pointer_q);
      pointer_close[port] = (u_check.wait_q[port] == '0) || gnt[port]
          || ((PORT_W + 1)'(distance) + (PORT_W + 1)'(u_check.wait_q[port])
              <= (PORT_W + 1)'(CGEN_REQ - 1));
    end
  end

  logic [3:0]             stage_valid;
  logic [3:0][PORT_W-1:0] stage_port;

  assign stage_valid = {u_cgen.info_q[3].valid, u_cgen.info_q[2].valid, u_cgen.info_q[1].valid,
                        u_cgen.info_q[0].valid};
  assign stage_port  = {u_cgen.info_q[3].port, u_cgen.info_q[2].port, u_cgen.info_q[1].port,
                        u_cgen.info_q[0].port};

  always_comb begin
    for (int stage = 0; stage < 4; stage++) begin
      logic [CGEN_REQ-1:0] granted;
      granted = u_check.granted_q[stage];
      stage_matches[stage] = ((granted & (granted - 1'b1)) == '0)
          && (stage_valid[stage] == (|granted)) && (!stage_valid[stage]
          || ((stage_port[stage] < PORT_W'(CGEN_REQ)) && granted[stage_port[stage]]));
    end
  end

  `LMK_PROVE(p_lemma_pointer_range, u_cgen.pointer_q < PORT_W'(CGEN_REQ), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_grant_range, u_cgen.grant_port_q < PORT_W'(CGEN_REQ), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_grant_onehot, ((gnt & (gnt - 1'b1)) == '0), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_grant_port, (u_cgen.grant_any_q == (|gnt))
             && (!u_cgen.grant_any_q || gnt[u_cgen.grant_port_q]), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_grant_pointer, !u_cgen.grant_any_q || (u_cgen.pointer_q
             == ((u_cgen.grant_port_q == PORT_W'(CGEN_REQ - 1)) ? '0 : u_cgen.grant_port_q + 1'b1)),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_pointer_close, &pointer_close, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_stages, &stage_matches, clk_i, rst_ni)

endmodule
