// Request sequencer: host slot requests, hardware commits and clone accesses, one at a time.
module lmk_sched_host
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_done_i,
    input  slot_req_t                     slot_req_i,
    output logic                          slot_req_ready_o,
    output slot_rsp_t                     slot_rsp_o,
    input  slot_life_t     [NUM_SLOT-1:0] life_i,
    input  logic           [ BLOCK_W-1:0] gps_newest_i,
    input  logic           [ BLOCK_W-1:0] glo_newest_i,
    input  rate_commit_t                  rate_commit_i,
    output logic                          rate_commit_ready_o,
    output commit_rsp_t                   rate_commit_rsp_o,
    input  mode_commit_t                  mode_commit_i,
    output logic                          mode_commit_ready_o,
    output commit_rsp_t                   mode_commit_rsp_o,
    output logic                          commit_refused_o,
    input  clone_seq_req_t                clone_req_i,
    output logic                          clone_ready_o,
    output clone_seq_rsp_t                clone_rsp_o,
    input  ctx_t                          clone_words_i,
    input  clone_reserve_t                clone_reserve_i,
    output agent_req_t                    agent_req_o,
    // The host has no use for the corrected and skipped flags
    // verilator lint_off UNUSEDSIGNAL
    input  agent_rsp_t                    agent_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output host_life_t                    life_o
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
  seq_owner_e                   owner_q;
  seq_owner_e                   last_owner_q;  // served last, lowest priority in the next turn
  logic        [     GEN_W-1:0] generation_q;  // generation named by a hardware commit
  logic                         clone_write_q;
  logic        [           3:0] wanted;  // valid requests by owner
  logic                         take;
  seq_owner_e                   pick;
  seq_owner_e                   turn_pick;  // first waiting owner in the turn
  logic        [           3:0] grant_q;  // owner whose ready is high, one-hot
  logic        [           3:0] grant_d;
  slot_req_t                    taken;
  logic                         hardware;
  logic                         reserved;
  // Only some fields of the request, the slot view and the two words are checked here
  // verilator lint_off UNUSEDSIGNAL
  slot_req_t                    req_q;
  slot_life_t                   life;
  ctx_param_t                   param;
  ctx_ctrl_t                    ctrl;
  // verilator lint_on UNUSEDSIGNAL
  logic        [           3:0] access_q;  // word access of the request, from 0
  logic        [           3:0] next_access;
  agent_req_t                   agent_next;
  agent_req_t                   agent_fields_q;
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
  assign hardware = (owner_q == OWNER_RATE) || (owner_q == OWNER_MODE);
  assign reserved = clone_reserve_i.valid && (clone_reserve_i.slot == req_q.slot);

  always_comb begin
    decide_error  = 1'b0;
    decide_refuse = 1'b0;
    decide_access = 1'b0;
    if (!slot_ok) begin
      decide_error = 1'b1;
    end else if (clone_write_q) begin
      decide_access = 1'b1;
    end else begin
      unique case (req_q.op)
        SLOT_OP_READ: decide_access = 1'b1;
        SLOT_OP_WRITE: begin
          decide_error = (req_q.word > CTX_ADDR_W'(CTX_CTRL))
              || ((life.state != SLOT_IDLE) && (life.state != SLOT_FAULTED));
          decide_access = !decide_error;
        end
        SLOT_OP_ARM: begin
          decide_refuse = !at_rest || reserved;
          decide_access = !decide_refuse;
        end
        SLOT_OP_DISABLE: ;
        SLOT_OP_COMMIT_RATE: begin
          decide_refuse = !engaged || life.rate_pending || (life.rate_hw != hardware)
              || (hardware && (generation_q != life.generation));
          decide_access = !decide_refuse;
        end
        SLOT_OP_COMMIT_MODE: begin
          decide_refuse = !engaged || life.mode_pending || (life.mode_hw != hardware)
              || (hardware && (generation_q != life.generation));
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
    if (clone_write_q) begin
      last_access = (access_q == 4'(CTX_WORDS - 1));
    end else begin
      unique case (req_q.op)
        SLOT_OP_ARM: last_access = (access_q == 4'd4);
        SLOT_OP_COMMIT_RATE: last_access = (access_q == 4'd1);
        default: last_access = 1'b1;
      endcase
    end
  end

  always_comb begin
    write_mask = '0;
    for (int lane = 0; lane < STRB_W; lane++) begin
      write_mask[(req_q.hi?HALF_W : 0)+lane*8+:8] = {8{req_q.strb[lane]}};
    end
  end

  // The request fields come from flops, set one access ahead, because the bank's write decode
  // behind them is the longest path of the scheduler.
  assign next_access = (state_q == HOST_DECIDE) ? '0 : access_q + 1'b1;

  always_comb begin
    agent_next = '0;
    agent_next.engine = slot_engine(req_q.slot);
    agent_next.phase = slot_phase(req_q.slot);
    agent_next.word = req_q.word;
    agent_next.kind = AGENT_READ;
    if (clone_write_q) begin
      agent_next.kind  = AGENT_WRITE;
      agent_next.word  = next_access[CTX_ADDR_W-1:0];
      agent_next.wdata = clone_words_i[next_access[CTX_ADDR_W-1:0]*CTX_WORD_W+:CTX_WORD_W];
      agent_next.wmask = '1;
    end else begin
      unique case (req_q.op)
        SLOT_OP_WRITE: begin
          agent_next.kind  = AGENT_MODIFY;
          agent_next.wdata = {req_q.wdata, req_q.wdata};
          agent_next.wmask = write_mask;
        end
        SLOT_OP_ARM: begin
          unique case (next_access)
            4'd0: agent_next.word = CTX_ADDR_W'(CTX_PARAM);
            4'd1: agent_next.word = CTX_ADDR_W'(CTX_CTRL);
            4'd2: agent_next.word = CTX_ADDR_W'(CTX_RATE_A);
            4'd3: agent_next.word = CTX_ADDR_W'(CTX_RATE_B);
            default: agent_next.word = CTX_ADDR_W'(CTX_MODE);
          endcase
          if (next_access >= 4'd2) begin
            agent_next.kind  = AGENT_WRITE;
            agent_next.wmask = '1;
          end
        end
        SLOT_OP_COMMIT_RATE: begin
          agent_next.kind = AGENT_WRITE;
          agent_next.word = (next_access != '0) ? CTX_ADDR_W'(CTX_RATE_B) : CTX_ADDR_W'(CTX_RATE_A);
          agent_next.wdata = (next_access != '0) ? CTX_WORD_W'(req_q.rate_b)
            : CTX_WORD_W'(req_q.rate_a);
          agent_next.wmask = '1;
        end
        SLOT_OP_COMMIT_MODE: begin
          agent_next.kind  = AGENT_WRITE;
          agent_next.word  = CTX_ADDR_W'(CTX_MODE);
          agent_next.wdata = CTX_WORD_W'(req_q.mode);
          agent_next.wmask = '1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_fields_q <= '0;
    end else if ((state_q == HOST_DECIDE) || ((state_q == HOST_ACCESS) && agent_rsp_i.done)) begin
      agent_fields_q <= agent_next;
      agent_fields_q.valid <= (state_d == HOST_ACCESS);
    end
  end

  assign agent_req_o = agent_fields_q;

  // TURN
  // Owners are served in turn, starting after the one served last.
  assign wanted = {clone_req_i.valid, mode_commit_i.valid, rate_commit_i.valid, slot_req_i.valid};

  always_comb begin
    logic [1:0] owner;
    logic found;
    turn_pick = OWNER_HOST;
    found = 1'b0;
    for (int step = 1; step <= 4; step++) begin
      owner = 2'(last_owner_q) + 2'(step);
      if (!found && wanted[owner]) begin
        found = 1'b1;
        turn_pick = seq_owner_e'(owner);
      end
    end
  end

  // GRANT
  // Ready leaves a register, so a port waits one cycle with its valid before it is granted. The
  // valid is held until ready, so the granted owner is still waiting when its ready is high.
  always_comb begin
    grant_d = '0;
    if ((state_d == HOST_IDLE) && init_done_i && !take && (|wanted)) begin
      grant_d[turn_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_d;
    end
  end

  always_comb begin
    pick = OWNER_HOST;
    for (int owner = 0; owner < 4; owner++) begin
      if (grant_q[owner]) begin
        pick = seq_owner_e'(owner);
      end
    end
  end

  assign take = (state_q == HOST_IDLE) && (|(grant_q & wanted));

  // Each request is brought into the form of a host request
  always_comb begin
    taken = slot_req_i;
    unique case (pick)
      OWNER_RATE: begin
        taken = '0;
        taken.op = SLOT_OP_COMMIT_RATE;
        taken.slot = rate_commit_i.slot;
        taken.rate_a = rate_commit_i.rate_a;
        taken.rate_b = rate_commit_i.rate_b;
      end
      OWNER_MODE: begin
        taken = '0;
        taken.op = SLOT_OP_COMMIT_MODE;
        taken.slot = mode_commit_i.slot;
        taken.mode = mode_commit_i.mode;
      end
      OWNER_CLONE: begin
        taken = '0;
        taken.op = clone_req_i.write ? SLOT_OP_WRITE : SLOT_OP_READ;
        taken.slot = clone_req_i.slot;
        taken.word = CTX_ADDR_W'(CTX_PARAM);
      end
      default: ;
    endcase
  end

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HOST_IDLE: begin
        if (take) begin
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
      owner_q <= OWNER_HOST;
      last_owner_q <= OWNER_CLONE;
      generation_q <= '0;
      clone_write_q <= 1'b0;
      rate_commit_rsp_o <= '0;
      mode_commit_rsp_o <= '0;
      commit_refused_o <= 1'b0;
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
      rate_commit_rsp_o <= '0;
      mode_commit_rsp_o <= '0;
      commit_refused_o <= 1'b0;

      unique case (state_q)
        HOST_IDLE: begin
          if (take) begin
            req_q <= taken;
            owner_q <= pick;
            last_owner_q <= pick;
            generation_q <= (pick == OWNER_MODE) ? mode_commit_i.generation
                : rate_commit_i.generation;
            clone_write_q <= (pick == OWNER_CLONE) && clone_req_i.write;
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
            end else if ((req_q.op != SLOT_OP_ARM) || (access_q == 4'd1)) begin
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
          unique case (owner_q)
            OWNER_HOST: begin
              slot_rsp_o.valid <= 1'b1;
              slot_rsp_o.error <= error_q || refused_q;
              slot_rsp_o.rdata <= req_q.hi ? data_q[CTX_WORD_W-1:HALF_W] : data_q[HALF_W-1:0];
            end
            OWNER_RATE: begin
              rate_commit_rsp_o.valid <= 1'b1;
              rate_commit_rsp_o.refused <= error_q || refused_q;
              commit_refused_o <= error_q || refused_q;
            end
            OWNER_MODE: begin
              mode_commit_rsp_o.valid <= 1'b1;
              mode_commit_rsp_o.refused <= error_q || refused_q;
              commit_refused_o <= error_q || refused_q;
            end
            default: ;
          endcase
        end
        default: ;
      endcase
    end
  end

  assign slot_req_ready_o = grant_q[OWNER_HOST];
  assign rate_commit_ready_o = grant_q[OWNER_RATE];
  assign mode_commit_ready_o = grant_q[OWNER_MODE];
  assign clone_ready_o = grant_q[OWNER_CLONE];

  // CLONE ANSWER
  // Combinational, so the clone ends on the edge that arms the target.
  assign clone_rsp_o.done = (state_q == HOST_FINISH) && (owner_q == OWNER_CLONE);
  assign clone_rsp_o.armed = clone_write_q && at_rest;
  assign clone_rsp_o.error = error_q;
  assign clone_rsp_o.rdata = data_q;

  // LIFECYCLE ACTIONS
  // Applied on the edge that raises the response, so a commit counts for the copy exactly when
  // its response pulse does.
  always_comb begin
    life_o = '0;
    life_o.slot = req_q.slot;
    life_o.hardware = hardware;
    life_o.rate_hw = clone_write_q ? clone_words_i.param.rate_hw : param.rate_hw;
    life_o.mode_hw = clone_write_q ? clone_words_i.param.mode_hw : param.mode_hw;
    life_o.band = clone_write_q ? clone_words_i.param.band : param.band;
    if (state_q == HOST_FINISH) begin
      life_o.refused = refused_q;
      life_o.arm = ((req_q.op == SLOT_OP_ARM) && done_ok_q) || (clone_write_q && at_rest);
      life_o.disable_req = (req_q.op == SLOT_OP_DISABLE) && done_ok_q;
      life_o.commit_rate = (req_q.op == SLOT_OP_COMMIT_RATE) && done_ok_q;
      life_o.commit_mode = (req_q.op == SLOT_OP_COMMIT_MODE) && done_ok_q;
    end
  end

  // ASSERTIONS
  `LMK_ASSERT(a_agent_valid, agent_req_o.valid == (state_q == HOST_ACCESS), clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_agent_hold, agent_req_o.valid, agent_rsp_i.done, agent_req_o, clk_i,
                        rst_ni)
  `LMK_ASSERT_KNOWN(a_ready_known, slot_req_ready_o, clk_i, rst_ni)
  `LMK_ASSERT(a_no_ready_before_init, !init_done_i |-> !slot_req_ready_o, clk_i, rst_ni)
  `LMK_ASSERT(a_grant_one, $onehot0(grant_q), clk_i, rst_ni)
  `LMK_ASSERT(a_grant_idle, (|grant_q) |-> (state_q == HOST_IDLE), clk_i, rst_ni)
  `LMK_ASSERT(a_grant_waiting, (grant_q & ~wanted) == '0, clk_i, rst_ni)
  `LMK_ASSERT(a_rsp_after_accept, slot_rsp_o.valid |-> (state_q == HOST_IDLE), clk_i, rst_ni)
  `LMK_ASSERT(a_one_action, $onehot0({life_o.arm, life_o.disable_req, life_o.commit_rate,
                                      life_o.commit_mode, life_o.refused}), clk_i, rst_ni)
  `LMK_COVER(c_arm_refused, life_o.refused && (req_q.op == SLOT_OP_ARM), clk_i, rst_ni)
  `LMK_COVER(c_commit_refused, life_o.refused && (req_q.op == SLOT_OP_COMMIT_RATE), clk_i, rst_ni)

endmodule
