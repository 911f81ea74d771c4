// Host slot port: reads, writes, arm, disable and shadow commits, one request at a time.
module lmk_sched_host
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_sched_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      init_done_i,
    input  slot_req_t                 slot_req_i,
    output logic                      slot_req_ready_o,
    output slot_rsp_t                 slot_rsp_o,
    input  slot_life_t [NUM_SLOT-1:0] life_i,
    input  logic       [ BLOCK_W-1:0] gps_newest_i,
    input  logic       [ BLOCK_W-1:0] glo_newest_i,
    output agent_req_t                agent_req_o,
    // The host has no use for the corrected and skipped flags
    // verilator lint_off UNUSEDSIGNAL
    input  agent_rsp_t                agent_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output host_life_t                life_o
);

  `include "lmk_assert.svh"

  localparam int unsigned HALF_W = CTX_WORD_W / 2;
  localparam int unsigned STRB_W = HALF_W / 8;
  localparam logic signed [BLOCK_W-1:0] START_LEAD = BLOCK_W'(2);

  typedef enum logic [2:0] {
    HOST_IDLE   = 3'd0,
    HOST_DECIDE = 3'd1,
    HOST_ACCESS = 3'd2,
    HOST_EVAL   = 3'd3,
    HOST_FINISH = 3'd4
  } host_state_e;

  host_state_e                  state_q;
  host_state_e                  state_d;
  // Only some fields of the request, the slot view and the two words are checked here
  // verilator lint_off UNUSEDSIGNAL
  slot_req_t                    req_q;
  slot_life_t                   life;
  ctx_param_t                   param;
  ctx_ctrl_t                    ctrl;
  // verilator lint_on UNUSEDSIGNAL
  logic        [           2:0] access_q;  // word access of the request, from 0
  logic        [CTX_WORD_W-1:0] param_q;
  logic        [CTX_WORD_W-1:0] data_q;  // read data, or CTRL during an arm
  logic                         double_q;
  logic                         error_q;
  logic                         refused_q;
  logic                         done_ok_q;  // arm, disable or commit takes effect

  logic                         slot_ok;
  logic                         at_rest;  // idle, or faulted with its report sent
  logic                         engaged;
  logic                         last_access;
  logic                         decide_error;
  logic                         decide_refuse;
  logic                         decide_access;
  logic                         arm_ok;
  logic        [   BLOCK_W-1:0] newest;
  logic signed [   BLOCK_W-1:0] lead;
  logic        [    CHIP_W-1:0] code_len;
  logic        [CTX_WORD_W-1:0] write_mask;

  // SLOT LOOKUP
  assign slot_ok = (req_q.slot < SLOT_W'(NUM_SLOT));
  assign life = (req_q.slot < SLOT_W'(NUM_SLOT)) ? life_i[req_q.slot] : '0;
  assign at_rest = (life.state == SLOT_IDLE) || ((life.state == SLOT_FAULTED) && !life.fault_report);
  assign engaged = (life.state == SLOT_ARMED) || (life.state == SLOT_RUNNING);

  // FIRST CHECKS
  always_comb begin
    decide_error  = 1'b0;
    decide_refuse = 1'b0;
    decide_access = 1'b0;
    if (!slot_ok) begin
      decide_error = 1'b1;
    end else begin
      unique case (req_q.op)
        SLOT_OP_READ: decide_access = 1'b1;
        SLOT_OP_WRITE: begin
          decide_error = (req_q.word > CTX_ADDR_W'(CTX_CTRL))
              || ((life.state != SLOT_IDLE) && (life.state != SLOT_FAULTED));
          decide_access = !decide_error;
        end
        SLOT_OP_ARM: begin
          decide_refuse = !at_rest;
          decide_access = at_rest;
        end
        SLOT_OP_DISABLE: ;
        SLOT_OP_COMMIT_RATE: begin
          decide_refuse = !engaged || life.rate_pending || life.rate_hw;
          decide_access = !decide_refuse;
        end
        SLOT_OP_COMMIT_MODE: begin
          decide_refuse = !engaged || life.mode_pending || life.mode_hw;
          decide_access = !decide_refuse;
        end
        default: decide_error = 1'b1;
      endcase
    end
  end

  // ARM CHECKS
  assign param = ctx_param_t'(param_q);
  assign ctrl = ctx_ctrl_t'(data_q);
  assign newest = (param.band == BAND_GPS) ? gps_newest_i : glo_newest_i;
  assign lead = $signed(param.start_block - newest);
  assign code_len = (param.band == BAND_GPS) ? CHIP_W'(GPS_CODE_LEN) : CHIP_W'(GLO_CODE_LEN);

  always_comb begin
    arm_ok = at_rest && !double_q;
    if ((param.band == BAND_GPS)
        && ((param.prn < PRN_W'(GPS_PRN_MIN)) || (param.prn > PRN_W'(GPS_PRN_MAX)))) begin
      arm_ok = 1'b0;
    end
    if ((ctrl.int_len == '0) || (ctrl.int_len > LEN_W'(INT_LEN_MAX))) begin
      arm_ok = 1'b0;
    end
    if (ctrl.partial >= ctrl.int_len) begin
      arm_ok = 1'b0;
    end
    if (ctrl.ms_in_bit >= MS_W'(MS_IN_BIT)) begin
      arm_ok = 1'b0;
    end
    if (ctrl.chip >= code_len) begin
      arm_ok = 1'b0;
    end
    if (lead < START_LEAD) begin
      arm_ok = 1'b0;
    end
  end

  // SHARED ACCESS
  // An arm reads PARAM and CTRL, then clears the three shadow words. Its request numbers restart
  // from zero, and a host write cannot reach a shadow word with a double-bit error otherwise.
  always_comb begin
    unique case (req_q.op)
      SLOT_OP_ARM: last_access = (access_q == 3'd4);
      SLOT_OP_COMMIT_RATE: last_access = (access_q == 3'd1);
      default: last_access = 1'b1;
    endcase
  end

  always_comb begin
    write_mask = '0;
    for (int lane = 0; lane < STRB_W; lane++) begin
      write_mask[(req_q.hi?HALF_W : 0)+lane*8+:8] = {8{req_q.strb[lane]}};
    end
  end

  always_comb begin
    agent_req_o = '0;
    agent_req_o.valid = (state_q == HOST_ACCESS);
    agent_req_o.engine = slot_engine(req_q.slot);
    agent_req_o.phase = slot_phase(req_q.slot);
    agent_req_o.word = req_q.word;
    agent_req_o.kind = AGENT_READ;
    unique case (req_q.op)
      SLOT_OP_WRITE: begin
        agent_req_o.kind  = AGENT_MODIFY;
        agent_req_o.wdata = {req_q.wdata, req_q.wdata};
        agent_req_o.wmask = write_mask;
      end
      SLOT_OP_ARM: begin
        unique case (access_q)
          3'd0: agent_req_o.word = CTX_ADDR_W'(CTX_PARAM);
          3'd1: agent_req_o.word = CTX_ADDR_W'(CTX_CTRL);
          3'd2: agent_req_o.word = CTX_ADDR_W'(CTX_RATE_A);
          3'd3: agent_req_o.word = CTX_ADDR_W'(CTX_RATE_B);
          default: agent_req_o.word = CTX_ADDR_W'(CTX_MODE);
        endcase
        if (access_q >= 3'd2) begin
          agent_req_o.kind  = AGENT_WRITE;
          agent_req_o.wmask = '1;
        end
      end
      SLOT_OP_COMMIT_RATE: begin
        agent_req_o.kind = AGENT_WRITE;
        agent_req_o.word = (access_q != '0) ? CTX_ADDR_W'(CTX_RATE_B) : CTX_ADDR_W'(CTX_RATE_A);
        agent_req_o.wdata = (access_q != '0) ? CTX_WORD_W'(req_q.rate_b)
            : CTX_WORD_W'(req_q.rate_a);
        agent_req_o.wmask = '1;
      end
      SLOT_OP_COMMIT_MODE: begin
        agent_req_o.kind  = AGENT_WRITE;
        agent_req_o.word  = CTX_ADDR_W'(CTX_MODE);
        agent_req_o.wdata = CTX_WORD_W'(req_q.mode);
        agent_req_o.wmask = '1;
      end
      default: ;
    endcase
  end

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HOST_IDLE: begin
        if (slot_req_i.valid && init_done_i) begin
          state_d = HOST_DECIDE;
        end
      end
      HOST_DECIDE: state_d = decide_access ? HOST_ACCESS : HOST_EVAL;
      HOST_ACCESS: begin
        if (agent_rsp_i.done && last_access) begin
          state_d = HOST_EVAL;
        end
      end
      HOST_EVAL: state_d = HOST_FINISH;
      HOST_FINISH: state_d = HOST_IDLE;
      default: state_d = HOST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HOST_IDLE;
      req_q <= '0;
      access_q <= '0;
      param_q <= '0;
      data_q <= '0;
      double_q <= 1'b0;
      error_q <= 1'b0;
      refused_q <= 1'b0;
      done_ok_q <= 1'b0;
      slot_rsp_o <= '0;
    end else begin
      state_q <= state_d;
      slot_rsp_o <= '0;

      unique case (state_q)
        HOST_IDLE: begin
          if (slot_req_i.valid && init_done_i) begin
            req_q <= slot_req_i;
          end
          access_q <= '0;
          double_q <= 1'b0;
        end
        HOST_DECIDE: begin
          error_q   <= decide_error;
          refused_q <= decide_refuse;
          done_ok_q <= !decide_error && !decide_refuse;
        end
        HOST_ACCESS: begin
          if (agent_rsp_i.done) begin
            access_q <= access_q + 1'b1;
            double_q <= double_q || agent_rsp_i.uncorrectable;
            if ((req_q.op == SLOT_OP_ARM) && (access_q == '0)) begin
              param_q <= agent_rsp_i.rdata;
            end else if ((req_q.op != SLOT_OP_ARM) || (access_q == 3'd1)) begin
              data_q <= agent_rsp_i.rdata;
            end
          end
        end
        HOST_EVAL: begin
          if (req_q.op == SLOT_OP_ARM && !refused_q) begin
            refused_q <= !arm_ok;
            done_ok_q <= arm_ok;
          end
          if (req_q.op == SLOT_OP_READ) begin
            error_q <= error_q || double_q;
          end
        end
        HOST_FINISH: begin
          slot_rsp_o.valid <= 1'b1;
          slot_rsp_o.error <= error_q || refused_q;
          slot_rsp_o.rdata <= req_q.hi ? data_q[CTX_WORD_W-1:HALF_W] : data_q[HALF_W-1:0];
        end
        default: ;
      endcase
    end
  end

  assign slot_req_ready_o = (state_q == HOST_IDLE) && init_done_i;

  // LIFECYCLE ACTIONS
  // Applied on the edge that raises the response, so a commit counts for the copy exactly when
  // its response pulse does.
  always_comb begin
    life_o = '0;
    life_o.slot = req_q.slot;
    life_o.rate_hw = param.rate_hw;
    life_o.mode_hw = param.mode_hw;
    if (state_q == HOST_FINISH) begin
      life_o.refused = refused_q;
      life_o.arm = (req_q.op == SLOT_OP_ARM) && done_ok_q;
      life_o.disable_req = (req_q.op == SLOT_OP_DISABLE) && done_ok_q;
      life_o.commit_rate = (req_q.op == SLOT_OP_COMMIT_RATE) && done_ok_q;
      life_o.commit_mode = (req_q.op == SLOT_OP_COMMIT_MODE) && done_ok_q;
    end
  end

  // ASSERTIONS
  `LMK_ASSERT_HANDSHAKE(a_agent_hold, agent_req_o.valid, agent_rsp_i.done, agent_req_o, clk_i,
                        rst_ni)
  `LMK_ASSERT_KNOWN(a_ready_known, slot_req_ready_o, clk_i, rst_ni)
  `LMK_ASSERT(a_no_ready_before_init, !init_done_i |-> !slot_req_ready_o, clk_i, rst_ni)
  `LMK_ASSERT(a_rsp_after_accept, slot_rsp_o.valid |-> (state_q == HOST_IDLE), clk_i, rst_ni)
  `LMK_ASSERT(a_one_action, $onehot0({life_o.arm, life_o.disable_req, life_o.commit_rate,
                                      life_o.commit_mode, life_o.refused}), clk_i, rst_ni)
  `LMK_COVER(c_arm_refused, life_o.refused && (req_q.op == SLOT_OP_ARM), clk_i, rst_ni)
  `LMK_COVER(c_commit_refused, life_o.refused && (req_q.op == SLOT_OP_COMMIT_RATE), clk_i, rst_ni)

endmodule
