// Context bank of one engine: four slots of eight SECDED words and the port schedule around them.
module lmk_sched_bank
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_sched_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  bank_ctl_t                       ctl_i,
    input  slot_life_t [SLOTS_PER_BANK-1:0] life_i,
    output ctx_load_t                       load_o,
    input  logic                            store_valid_i,
    input  logic       [        SLOT_W-1:0] store_slot_i,
    input  logic                            store_write_i,
    input  ctx_state_t                      store_state_i,
    input  agent_req_t                      agent_req_i,
    output agent_rsp_t                      agent_rsp_o,
    output bank_err_t                       err_o
);

  `include "lmk_assert.svh"

  localparam int unsigned STATE_WORDS = 4;
  localparam int unsigned DRAIN_CYCLES = 23;  // store to drained, at most

  typedef enum logic [1:0] {
    STEP_IDLE    = 2'd0,
    STEP_CAPTURE = 2'd1,
    STEP_FINISH  = 2'd2,  // write back or merge, then done
    STEP_DONE    = 2'd3   // plain write or skip, done
  } agent_step_e;

  typedef enum logic [1:0] {
    READ_NONE  = 2'd0,
    READ_LOAD  = 2'd1,
    READ_AGENT = 2'd2
  } read_owner_e;

  function automatic logic [SLOT_W-1:0] bank_slot(input logic [PHASE_W-1:0] phase);
    return SLOT_W'(ENGINE) + SLOT_W'(phase) * SLOT_W'(NUM_ENGINE);
  endfunction

  // RAM PORT
  logic ram_req;
  logic ram_we;
  logic [BANK_ADDR_W-1:0] ram_addr;
  logic [CTX_WORD_W-1:0] ram_wdata;
  logic [CTX_CHECK_W-1:0] ram_check;
  logic [CTX_CODE_W-1:0] ram_rdata;

  // DECODE
  logic [CTX_WORD_W-1:0] dec_data;
  logic dec_corrected;
  logic dec_uncorrectable;
  read_owner_e read_owner_q;
  read_owner_e read_owner_d;
  logic [CTX_ADDR_W-1:0] read_word_q;

  // LOAD
  logic [CTX_WORDS-1:0][CTX_WORD_W-1:0] load_buf_q;
  logic load_busy_q;  // this phase's slot is being loaded
  logic [PHASE_W-1:0] load_phase_q;
  logic [CTX_WORDS-1:0] fix_mask_q;  // corrected words still to be written back
  logic load_double_q;
  logic load_go;
  logic load_read;
  ctx_load_t load_q;
  logic [CTX_ADDR_W-1:0] fix_word;

  // STORE
  ctx_state_t store_buf_q;
  logic [STATE_WORDS-1:0] drain_mask_q;
  logic [PHASE_W-1:0] drain_phase_q;
  logic [SLOTS_PER_BANK-1:0] store_hit;
  logic [PHASE_W-1:0] store_phase;
  logic store_accept;
  logic [1:0] drain_index;
  logic [SLOTS_PER_BANK-1:0] held_q;

  // SHARED AGENT
  agent_step_e step_q;
  agent_step_e step_d;
  agent_req_t agent_q;
  logic [CTX_WORD_W-1:0] agent_data_q;
  logic agent_corrected_q;
  logic agent_uncorrectable_q;
  logic agent_skipped_q;
  logic agent_grant;
  logic agent_skip;
  logic agent_locked;
  logic agent_held_state;  // corrections of held state words are left to the store

  // PORT USE
  logic use_fix;
  logic use_drain;
  logic use_agent_finish;
  logic use_agent_start;
  logic own_req;  // a scheduled step holds the port
  logic own_we;
  logic [BANK_ADDR_W-1:0] own_addr;
  logic [CTX_WORD_W-1:0] own_wdata;
  logic [CTX_CHECK_W-1:0] own_check;
  read_owner_e own_read;
  logic [CTX_CHECK_W-1:0] start_check;

  bank_err_t err_q;

  // STORE DECODE
  always_comb begin
    store_phase = '0;
    for (int phase = 0; phase < SLOTS_PER_BANK; phase++) begin
      store_hit[phase] = (store_slot_i == bank_slot(PHASE_W'(phase)));
      if (store_hit[phase]) begin
        store_phase = PHASE_W'(phase);
      end
    end
  end

  assign store_accept = store_valid_i && (|store_hit);

  // PORT ARBITRATION
  // Fixed order: initialization, load reads, the shared agent's locked steps, write-back of
  // corrected load words, store drain, then a new shared access. The agent never starts in the
  // cycles where its three steps could reach the next load read.
  // A new shared access may start in the cycle a store arrives, so that the store port feeds
  // flops only. The drain then waits for the access, as for one started a cycle earlier.
  assign load_go = ctl_i.load_first && life_i[ctl_i.load_phase].load;
  assign load_read = ctl_i.load_read && (ctl_i.load_first ? load_go : load_busy_q);
  assign agent_locked = (step_q == STEP_CAPTURE) || (step_q == STEP_FINISH);

  assign use_agent_finish = (step_q == STEP_FINISH);
  assign agent_held_state = ctx_is_state(agent_q.word) && held_q[agent_q.phase];
  assign use_fix = !ctl_i.init && !ctl_i.load_read && !agent_locked && (|fix_mask_q);
  assign use_drain = !ctl_i.init && !ctl_i.load_read && !agent_locked && !(|fix_mask_q)
      && (|drain_mask_q);
  assign agent_grant = agent_req_i.valid && (agent_req_i.engine == ENGINE_W'(ENGINE))
      && (step_q == STEP_IDLE) && ctl_i.shared_open && !ctl_i.init && !ctl_i.load_read
      && !(|fix_mask_q) && !(|drain_mask_q);
  assign agent_skip = (agent_req_i.kind == AGENT_SCRUB) && ctx_is_state(
      agent_req_i.word
  ) && held_q[agent_req_i.phase];

  always_comb begin
    fix_word = '0;
    for (int word = CTX_WORDS - 1; word >= 0; word--) begin
      if (fix_mask_q[word]) begin
        fix_word = CTX_ADDR_W'(word);
      end
    end
    drain_index = '0;
    for (int word = STATE_WORDS - 1; word >= 0; word--) begin
      if (drain_mask_q[word]) begin
        drain_index = 2'(word);
      end
    end
  end

  // Scheduled steps
  always_comb begin
    own_req = 1'b0;
    own_we = 1'b0;
    own_addr = '0;
    own_wdata = '0;
    own_read = READ_NONE;

    if (ctl_i.init) begin
      own_req  = 1'b1;
      own_we   = 1'b1;
      own_addr = ctl_i.init_addr;
    end else if (load_read) begin
      own_req  = 1'b1;
      own_addr = {ctl_i.load_phase, ctl_i.load_word};
      own_read = READ_LOAD;
    end else if (use_agent_finish) begin
      own_addr = {agent_q.phase, agent_q.word};
      if (agent_q.kind == AGENT_MODIFY) begin
        own_req = 1'b1;
        own_we = 1'b1;
        own_wdata = (agent_data_q & ~agent_q.wmask) | (agent_q.wdata & agent_q.wmask);
      end else if (agent_corrected_q && !agent_held_state) begin
        own_req = 1'b1;
        own_we = 1'b1;
        own_wdata = agent_data_q;
      end
    end else if (use_fix) begin
      own_req = 1'b1;
      own_we = 1'b1;
      own_addr = {load_phase_q, fix_word};
      own_wdata = load_buf_q[fix_word];
    end else if (use_drain) begin
      own_req = 1'b1;
      own_we = 1'b1;
      own_addr = {drain_phase_q, CTX_ADDR_W'(CTX_CARR) + CTX_ADDR_W'(drain_index)};
      own_wdata = store_buf_q[drain_index*CTX_WORD_W+:CTX_WORD_W];
    end
  end

  // STORAGE
  // Each source is encoded before the port select, so that the late grant of a new shared access
  // steers a finished codeword instead of feeding the encoder.
  lmk_secded_enc u_enc_own (
      .data_i (own_wdata),
      .check_o(own_check)
  );

  lmk_secded_enc u_enc_start (
      .data_i (agent_req_i.wdata),
      .check_o(start_check)
  );

  // A grant needs an idle port and a finished agent, so the two sources never overlap and are
  // merged by OR.
  assign use_agent_start = agent_grant && !agent_skip;

  always_comb begin
    ram_req = own_req || use_agent_start;
    ram_we = own_we || (use_agent_start && (agent_req_i.kind == AGENT_WRITE));
    ram_addr = own_addr | (use_agent_start ? {agent_req_i.phase, agent_req_i.word} : '0);
    ram_wdata = own_wdata | (use_agent_start ? agent_req_i.wdata : '0);
    ram_check = own_check | (use_agent_start ? start_check : '0);
    read_owner_d = own_read;
    if (use_agent_start && (agent_req_i.kind != AGENT_WRITE)) begin
      read_owner_d = READ_AGENT;
    end
  end

  lmk_ram_sp #(
      .DEPTH(BANK_WORDS),
      .WIDTH(CTX_CODE_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i({ram_check, ram_wdata}),
      .wmask_i({CTX_CODE_W{1'b1}}),
      .rdata_o(ram_rdata)
  );

  lmk_secded_dec u_dec (
      .code_i         (ram_rdata),
      .data_o         (dec_data),
      .corrected_o    (dec_corrected),
      .uncorrectable_o(dec_uncorrectable)
  );

  // READ CAPTURE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_owner_q <= READ_NONE;
      read_word_q <= '0;
      err_q <= '0;
    end else begin
      read_owner_q <= read_owner_d;
      read_word_q <= ctl_i.load_word;
      err_q.valid <= (read_owner_q != READ_NONE);
      err_q.phase <= (read_owner_q == READ_LOAD) ? load_phase_q : agent_q.phase;
      err_q.corrected <= (read_owner_q != READ_NONE) && dec_corrected;
      err_q.uncorrectable <= (read_owner_q != READ_NONE) && dec_uncorrectable;
    end
  end

  assign err_o = err_q;

  // LOAD BUFFER
  // Not reset: the words are qualified by load_o.valid.
  always_ff @(posedge clk_i) begin
    if (read_owner_q == READ_LOAD) begin
      load_buf_q[read_word_q] <= dec_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_busy_q <= 1'b0;
      load_phase_q <= '0;
      fix_mask_q <= '0;
      load_double_q <= 1'b0;
    end else begin
      if (ctl_i.load_first) begin
        load_busy_q   <= load_go;
        load_phase_q  <= ctl_i.load_phase;
        load_double_q <= 1'b0;
      end else if (read_owner_q == READ_LOAD) begin
        load_double_q <= load_double_q || dec_uncorrectable;
      end
      if (read_owner_q == READ_LOAD && dec_corrected) begin
        fix_mask_q[read_word_q] <= 1'b1;
      end
      if (use_fix) begin
        fix_mask_q[fix_word] <= 1'b0;
      end
    end
  end

  // LOAD DELIVERY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      load_q.valid <= ctl_i.deliver && load_busy_q;
      if (ctl_i.deliver) begin
        load_q.slot <= bank_slot(load_phase_q);
        load_q.state <= load_double_q ? SLOT_FAULTED : life_i[load_phase_q].state;
        load_q.disable_req <= life_i[load_phase_q].disable_req;
        load_q.fault_report <= life_i[load_phase_q].fault_report || load_double_q;
        load_q.rate_req <= life_i[load_phase_q].rate_copy;
        load_q.mode_req <= life_i[load_phase_q].mode_copy;
        load_q.generation <= life_i[load_phase_q].generation;
      end
    end
  end

  always_comb begin
    load_o = load_q;
    load_o.ctx = ctx_t'(load_buf_q);
  end

  // STORE BUFFER AND HOLD
  always_ff @(posedge clk_i) begin
    if (store_accept && store_write_i) begin
      store_buf_q <= store_state_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_mask_q <= '0;
      drain_phase_q <= '0;
      held_q <= '0;
    end else begin
      if (store_accept) begin
        drain_mask_q  <= (store_write_i && (life_i[store_phase].state != SLOT_FAULTED)) ? '1 : '0;
        drain_phase_q <= store_phase;
      end else if (use_drain) begin
        drain_mask_q[drain_index] <= 1'b0;
      end
      for (int phase = 0; phase < SLOTS_PER_BANK; phase++) begin
        if (load_q.valid && (load_q.slot == bank_slot(PHASE_W'(phase)))) begin
          held_q[phase] <= 1'b1;
        end else if (store_accept && store_hit[phase]) begin
          held_q[phase] <= 1'b0;
        end
      end
    end
  end

  // SHARED AGENT STEPS
  always_comb begin
    step_d = step_q;
    unique case (step_q)
      STEP_IDLE: begin
        if (agent_grant) begin
          step_d = ((agent_req_i.kind == AGENT_WRITE) || agent_skip) ? STEP_DONE : STEP_CAPTURE;
        end
      end
      STEP_CAPTURE: step_d = STEP_FINISH;
      STEP_FINISH: step_d = STEP_IDLE;
      STEP_DONE: step_d = STEP_IDLE;
      default: step_d = STEP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_IDLE;
      agent_q <= '0;
      agent_corrected_q <= 1'b0;
      agent_uncorrectable_q <= 1'b0;
      agent_skipped_q <= 1'b0;
    end else begin
      step_q <= step_d;
      if (agent_grant) begin
        agent_q <= agent_req_i;
        agent_skipped_q <= agent_skip;
        agent_corrected_q <= 1'b0;
        agent_uncorrectable_q <= 1'b0;
      end
      if (read_owner_q == READ_AGENT) begin
        agent_corrected_q <= dec_corrected;
        agent_uncorrectable_q <= dec_uncorrectable;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_owner_q == READ_AGENT) begin
      agent_data_q <= dec_data;
    end
  end

  assign agent_rsp_o.done = (step_q == STEP_FINISH) || (step_q == STEP_DONE);
  assign agent_rsp_o.rdata = agent_data_q;
  assign agent_rsp_o.corrected = agent_corrected_q;
  assign agent_rsp_o.uncorrectable = agent_uncorrectable_q;
  assign agent_rsp_o.skipped = agent_skipped_q;

  // ASSERTIONS
  `LMK_ASSERT_KNOWN(a_load_valid_known, load_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_ram_req_known, ram_req, clk_i, rst_ni)
  `LMK_ASSERT(a_store_owned, store_valid_i |-> (|store_hit), clk_i, rst_ni)
  `LMK_ASSERT(a_store_held, store_accept |-> held_q[store_phase], clk_i, rst_ni)
  `LMK_ASSERT(a_store_spacing, store_accept |-> (drain_mask_q == '0), clk_i, rst_ni)
  `LMK_ASSERT(a_drain_bound, store_accept |-> ##[1:DRAIN_CYCLES] (drain_mask_q == '0), clk_i,
              rst_ni)
  `LMK_ASSERT(a_agent_clear_of_load, agent_locked |-> !ctl_i.load_read, clk_i, rst_ni)
  `LMK_ASSERT(a_fix_before_store,
              (store_accept && (store_phase == load_phase_q)) |-> !(|fix_mask_q), clk_i, rst_ni)
  `LMK_ASSERT(a_agent_owner,
              agent_locked |-> (agent_q.valid && (agent_q.engine == ENGINE_W'(ENGINE))), clk_i,
              rst_ni)
  `LMK_ASSERT(a_no_load_in_init, ctl_i.init |-> !load_read, clk_i, rst_ni)
  `LMK_ASSERT(a_scrub_skips_held, (agent_grant && agent_req_i.kind == AGENT_SCRUB && ctx_is_state(
                                  agent_req_i.word) && held_q[agent_req_i.phase]) |-> !ram_req,
              clk_i, rst_ni)
  `LMK_ASSERT(a_load_follows_go, load_go |-> ##(LOAD_CYCLE-LOAD_READ_FIRST) load_q.valid, clk_i,
              rst_ni)
  `LMK_ASSERT(a_load_needs_go, load_q.valid |-> $past(load_go, LOAD_CYCLE - LOAD_READ_FIRST),
              clk_i, rst_ni)
  `LMK_PROVE(p_load_phase, !load_q.valid || (load_q.slot == bank_slot(ctl_i.load_phase)), clk_i,
             rst_ni)
  `LMK_PROVE(p_held_state_writer,
             !(ram_we && use_agent_finish && (agent_q.kind != AGENT_MODIFY) && ctx_is_state(
             agent_q.word) && held_q[agent_q.phase]), clk_i, rst_ni)
  `LMK_ASSERT(a_held_state_writer,
              !(ram_we && use_agent_finish && (agent_q.kind != AGENT_MODIFY) && ctx_is_state(
              agent_q.word) && held_q[agent_q.phase]), clk_i, rst_ni)
  `LMK_ASSERT(a_port_exclusive, use_agent_start |-> !own_req, clk_i, rst_ni)
  `LMK_PROVE(
      p_port_exclusive,
      !use_agent_start || !(ctl_i.init || load_read || use_agent_finish || use_fix || use_drain),
      clk_i, rst_ni)
  `LMK_PROVE(p_agent_atomic, !agent_locked || !(use_fix || use_drain || load_read), clk_i, rst_ni)
  `LMK_COVER(c_fix, use_fix, clk_i, rst_ni)
  `LMK_COVER(c_skip, agent_grant && agent_skip, clk_i, rst_ni)
  `LMK_COVER(c_drain_wait, (|drain_mask_q) && ctl_i.load_read, clk_i, rst_ni)

endmodule
