// Code window service: 16 chips of any GPS C/A or GLONASS code from any chip.
module lmk_cgen
  import lmk_pkg::*;
  import lmk_cgen_jump_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  cgen_req_t [CGEN_REQ-1:0] req_i,
    output logic      [CGEN_REQ-1:0] gnt_o,
    output cgen_rsp_t [CGEN_REQ-1:0] rsp_o
);

  `include "lmk_assert.svh"

  localparam int unsigned TAP_W = 4;
  localparam int unsigned GROUP_A_END = 4;  // chip bits 0..3 in the first jump stage
  localparam int unsigned GROUP_B_END = 7;  // bits 4..6, then 7..9

  typedef logic [GPS_STAGES-1:0] gps_state_t;
  typedef logic [GLO_STAGES-1:0] glo_state_t;

  typedef struct packed {
    logic                  valid;
    logic [CGEN_REQ_W-1:0] port;
    band_e                 band;
    logic [CHIP_W-1:0]     chip;
    logic                  prn_ok;
    logic [TAP_W-1:0]      tap_a;
    logic [TAP_W-1:0]      tap_b;
  } stage_info_t;

  typedef struct packed {
    gps_state_t g1;
    gps_state_t g2;
    glo_state_t glo;
  } stage_state_t;

  // G2 PHASE SELECTOR TAPS
  function automatic logic [2*TAP_W-1:0] g2_taps(input logic [PRN_W-1:0] prn);
    unique case (prn)
      6'd1:    g2_taps = {4'd2, 4'd6};
      6'd2:    g2_taps = {4'd3, 4'd7};
      6'd3:    g2_taps = {4'd4, 4'd8};
      6'd4:    g2_taps = {4'd5, 4'd9};
      6'd5:    g2_taps = {4'd1, 4'd9};
      6'd6:    g2_taps = {4'd2, 4'd10};
      6'd7:    g2_taps = {4'd1, 4'd8};
      6'd8:    g2_taps = {4'd2, 4'd9};
      6'd9:    g2_taps = {4'd3, 4'd10};
      6'd10:   g2_taps = {4'd2, 4'd3};
      6'd11:   g2_taps = {4'd3, 4'd4};
      6'd12:   g2_taps = {4'd5, 4'd6};
      6'd13:   g2_taps = {4'd6, 4'd7};
      6'd14:   g2_taps = {4'd7, 4'd8};
      6'd15:   g2_taps = {4'd8, 4'd9};
      6'd16:   g2_taps = {4'd9, 4'd10};
      6'd17:   g2_taps = {4'd1, 4'd4};
      6'd18:   g2_taps = {4'd2, 4'd5};
      6'd19:   g2_taps = {4'd3, 4'd6};
      6'd20:   g2_taps = {4'd4, 4'd7};
      6'd21:   g2_taps = {4'd5, 4'd8};
      6'd22:   g2_taps = {4'd6, 4'd9};
      6'd23:   g2_taps = {4'd1, 4'd3};
      6'd24:   g2_taps = {4'd4, 4'd6};
      6'd25:   g2_taps = {4'd5, 4'd7};
      6'd26:   g2_taps = {4'd6, 4'd8};
      6'd27:   g2_taps = {4'd7, 4'd9};
      6'd28:   g2_taps = {4'd8, 4'd10};
      6'd29:   g2_taps = {4'd1, 4'd6};
      6'd30:   g2_taps = {4'd2, 4'd7};
      6'd31:   g2_taps = {4'd3, 4'd8};
      6'd32:   g2_taps = {4'd4, 4'd9};
      6'd33:   g2_taps = {4'd5, 4'd10};
      6'd34:   g2_taps = {4'd4, 4'd10};
      6'd35:   g2_taps = {4'd1, 4'd7};
      6'd36:   g2_taps = {4'd2, 4'd8};
      6'd37:   g2_taps = {4'd4, 4'd10};
      default: g2_taps = {4'd1, 4'd1};  // the two taps cancel, and prn_ok blanks the window
    endcase
  endfunction

  // MATRIX STEPS
  function automatic gps_state_t gps_apply(input gps_state_t rows[GPS_STAGES],
                                           input gps_state_t state);
    gps_state_t result;
    for (int r = 0; r < GPS_STAGES; r++) begin
      result[r] = ^(rows[r] & state);
    end
    return result;
  endfunction

  function automatic glo_state_t glo_apply(input glo_state_t rows[GLO_STAGES],
                                           input glo_state_t state);
    glo_state_t result;
    for (int r = 0; r < GLO_STAGES; r++) begin
      result[r] = ^(rows[r] & state);
    end
    return result;
  endfunction

  function automatic stage_state_t jump(input stage_state_t state, input logic [CHIP_W-1:0] chip,
                                        input int unsigned first, input int unsigned last);
    stage_state_t result;
    result = state;
    for (int unsigned k = first; k < last; k++) begin
      if (chip[k]) begin
        result.g1  = gps_apply(G1_JUMP[k], result.g1);
        result.g2  = gps_apply(G2_JUMP[k], result.g2);
        result.glo = glo_apply(GLO_JUMP[k], result.glo);
      end
    end
    return result;
  endfunction

  // ROUND-ROBIN ARBITER
  // The grant is registered. It is decided one cycle ahead among the requests that are valid and
  // not granted in this cycle, which stay valid in the next one because a request is held until
  // its grant.
  logic [  CGEN_REQ-1:0] candidate;
  logic [  CGEN_REQ-1:0] above_pointer;
  logic [CGEN_REQ_W-1:0] pointer_q;
  logic [CGEN_REQ_W-1:0] next_port;
  logic                  next_any;
  logic                  next_found;
  logic [  CGEN_REQ-1:0] gnt_q;
  logic [CGEN_REQ_W-1:0] grant_port_q;
  logic                  grant_any_q;

  always_comb begin
    for (int r = 0; r < CGEN_REQ; r++) begin
      candidate[r]     = req_i[r].valid && !gnt_q[r];
      above_pointer[r] = candidate[r] && (CGEN_REQ_W'(r) >= pointer_q);
    end
  end

  always_comb begin
    next_port  = '0;
    next_found = 1'b0;
    for (int r = 0; r < CGEN_REQ; r++) begin
      if (above_pointer[r] && !next_found) begin
        next_port  = CGEN_REQ_W'(r);
        next_found = 1'b1;
      end
    end
    for (int r = 0; r < CGEN_REQ; r++) begin
      if (candidate[r] && !next_found) begin
        next_port  = CGEN_REQ_W'(r);
        next_found = 1'b1;
      end
    end
    next_any = |candidate;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q    <= '0;
      gnt_q        <= '0;
      grant_port_q <= '0;
      grant_any_q  <= 1'b0;
    end else begin
      gnt_q            <= '0;
      gnt_q[next_port] <= next_any;
      grant_port_q     <= next_port;
      grant_any_q      <= next_any;
      if (next_any) begin
        pointer_q <= (next_port == CGEN_REQ_W'(CGEN_REQ - 1)) ? '0 : next_port + 1'b1;
      end
    end
  end

  assign gnt_o = gnt_q;

  // STAGE 1: CAPTURE
  // The valid bit of the granted request is not needed, grant_any_q stands for it
  // verilator lint_off UNUSEDSIGNAL
  cgen_req_t                  granted_req;
  // verilator lint_on UNUSEDSIGNAL
  band_e                      granted_band;
  logic         [  PRN_W-1:0] granted_prn;
  logic         [ CHIP_W-1:0] granted_chip;
  logic         [2*TAP_W-1:0] granted_taps;
  stage_info_t                info_d       [4];
  stage_info_t                info_q       [4];
  stage_state_t               state_d      [3];
  stage_state_t               state_q      [3];

  assign granted_req  = (grant_port_q < CGEN_REQ_W'(CGEN_REQ)) ? req_i[grant_port_q] : '0;
  assign granted_band = granted_req.band;
  assign granted_prn  = granted_req.prn;
  assign granted_chip = granted_req.chip;
  assign granted_taps = g2_taps(granted_prn);

  always_comb begin
    info_d[0].valid = grant_any_q;
    info_d[0].port = grant_port_q;
    info_d[0].band = granted_band;
    info_d[0].chip = granted_chip;
    info_d[0].prn_ok = (granted_prn >= PRN_W'(GPS_PRN_MIN)) && (granted_prn <= PRN_W'(GPS_PRN_MAX));
    info_d[0].tap_a = granted_taps[2*TAP_W-1:TAP_W];
    info_d[0].tap_b = granted_taps[TAP_W-1:0];
  end

  // STAGES 2 TO 4: JUMPS
  localparam stage_state_t START_STATE = '1;

  assign state_d[0] = jump(START_STATE, info_q[0].chip, 0, GROUP_A_END);
  assign state_d[1] = jump(state_q[0], info_q[1].chip, GROUP_A_END, GROUP_B_END);
  assign state_d[2] = jump(state_q[1], info_q[2].chip, GROUP_B_END, JUMP_COUNT);

  assign info_d[1]  = info_q[0];
  assign info_d[2]  = info_q[1];
  assign info_d[3]  = info_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 4; s++) begin
        info_q[s] <= '0;
      end
      for (int s = 0; s < 3; s++) begin
        state_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < 4; s++) begin
        info_q[s] <= info_d[s];
      end
      for (int s = 0; s < 3; s++) begin
        state_q[s] <= state_d[s];
      end
    end
  end

  // STAGE 5: UNROLL AND TAPS
  logic [  CODE_WIN-1:0] g1_bits;
  logic [  CODE_WIN-1:0] glo_bits;
  logic [G2_SEQ_LEN-1:0] g2_seq;
  logic [  CODE_WIN-1:0] g2_bits_a;
  logic [  CODE_WIN-1:0] g2_bits_b;
  logic [  CODE_WIN-1:0] window_d;

  always_comb begin
    for (int i = 0; i < CODE_WIN; i++) begin
      g1_bits[i]  = ^(G1_OUT[i] & state_q[2].g1);
      glo_bits[i] = ^(GLO_OUT[i] & state_q[2].glo);
    end
    for (int j = 0; j < G2_SEQ_LEN; j++) begin
      g2_seq[j] = ^(G2_SEQ[j] & state_q[2].g2);
    end
  end

  // Stage k at step i is sequence bit i - k + 10, so the shift is 10 - k.
  assign g2_bits_a = CODE_WIN'(g2_seq >> (TAP_W'(GPS_STAGES) - info_q[3].tap_a));
  assign g2_bits_b = CODE_WIN'(g2_seq >> (TAP_W'(GPS_STAGES) - info_q[3].tap_b));

  always_comb begin
    if (info_q[3].band == BAND_GLO) begin
      window_d = glo_bits;
    end else if (info_q[3].prn_ok) begin
      window_d = g1_bits ^ g2_bits_a ^ g2_bits_b;
    end else begin
      window_d = '0;
    end
  end

  // RESPONSES
  // Every port has its own response register, so the window reaches each engine and the search
  // from flops that can be placed beside them.
  cgen_rsp_t [CGEN_REQ-1:0] rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      for (int r = 0; r < CGEN_REQ; r++) begin
        rsp_q[r].valid <= info_q[3].valid && (info_q[3].port == CGEN_REQ_W'(r));
        rsp_q[r].chips <= (info_q[3].valid && (info_q[3].port == CGEN_REQ_W'(r))) ? window_d : '0;
      end
    end
  end

  assign rsp_o = rsp_q;

  // ASSERTIONS
  logic [CGEN_REQ-1:0] req_valid;

  always_comb begin
    for (int r = 0; r < CGEN_REQ; r++) begin
      req_valid[r] = req_i[r].valid;
    end
  end

  `LMK_ASSERT(GrantOneHot, $onehot0(gnt_o), clk_i, rst_ni)
  `LMK_ASSERT(GrantToValid, (gnt_o & ~req_valid) == '0, clk_i, rst_ni)
  `LMK_ASSERT(GrantPortMatches, grant_any_q == (|gnt_o) && (!grant_any_q || gnt_o[grant_port_q]),
              clk_i, rst_ni)
  `LMK_ASSERT(GrantWhenAsked, (|(req_valid & ~gnt_o)) |=> (|gnt_o), clk_i, rst_ni)
  `LMK_ASSERT(ResponseOneHot, $onehot0({rsp_o[12].valid, rsp_o[11].valid, rsp_o[10].valid,
                                        rsp_o[9].valid, rsp_o[8].valid, rsp_o[7].valid,
                                        rsp_o[6].valid, rsp_o[5].valid, rsp_o[4].valid,
                                        rsp_o[3].valid, rsp_o[2].valid, rsp_o[1].valid,
                                        rsp_o[0].valid}), clk_i, rst_ni)
  `LMK_ASSERT(PointerInRange, pointer_q < CGEN_REQ_W'(CGEN_REQ), clk_i, rst_ni)
  `LMK_ASSERT(GrantInRange, grant_port_q < CGEN_REQ_W'(CGEN_REQ), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(GrantKnown, gnt_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(ResponseKnown, rsp_o, clk_i, rst_ni)

  for (genvar r = 0; r < CGEN_REQ; r++) begin : gen_handshake
    `LMK_ASSERT_HANDSHAKE(RequestHeld, req_i[r].valid, gnt_o[r], req_i[r], clk_i, rst_ni)
  end

endmodule
