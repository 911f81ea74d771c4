// AXI4-Lite register slave with the slot windows, staging and interrupts.
module lmk_csr
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    input  logic [REG_DATA_W-1:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    output logic [           1:0] s_axil_bresp_o,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,
    output logic [REG_DATA_W-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,

    input logic init_done_i,

    // Front ends
    output fe_cfg_t                   fe_cfg_o,
    output dfe_cfg_t    [NUM_ANT-1:0] dfe_cfg_o,
    input  dfe_status_t [NUM_ANT-1:0] dfe_status_i,

    // Scheduler
    output sched_cfg_t                   sched_cfg_o,
    input  sched_status_t                sched_status_i,
    output slot_req_t                    slot_req_o,
    input  logic                         slot_req_ready_i,
    input  slot_rsp_t                    slot_rsp_i,
    input  slot_status_t  [NUM_SLOT-1:0] slot_status_i,
    output slot_clear_t                  slot_clear_o,

    // Timebase and records
    output tbase_cfg_t    tbase_cfg_o,
    input  tbase_status_t tbase_status_i,
    output rec_cfg_t      rec_cfg_o,
    input  rec_status_t   rec_status_i,

    // Loops, bit synchronization, snapshot, search and clone
    output loop_cfg_t     loop_cfg_o,
    output bsync_cfg_t    bsync_cfg_o,
    output snap_cfg_t     snap_cfg_o,
    input  snap_status_t  snap_status_i,
    output acq_cfg_t      acq_cfg_o,
    input  acq_status_t   acq_status_i,
    output clone_req_t    clone_o,
    input  clone_status_t clone_status_i,
    output unit_req_t     loop_req_o,
    input  logic          loop_req_ready_i,
    input  unit_rsp_t     loop_rsp_i,
    output unit_req_t     bsync_req_o,
    input  logic          bsync_req_ready_i,
    input  unit_rsp_t     bsync_rsp_i,
    output unit_req_t     att_req_o,
    input  logic          att_req_ready_i,
    input  unit_rsp_t     att_rsp_i,

    // Inertial aiding
    output aid_cfg_t    aid_cfg_o,
    input  aid_status_t aid_status_i,
    output aid_clear_t  aid_clear_o,

    // Interrupts
    input  logic [IRQ_SOURCES-1:0] irq_set_i,
    output logic [    NUM_IRQ-1:0] irq_o
);

  `include "lmk_assert.svh"

  localparam int unsigned StrbW = REG_DATA_W / 8;
  localparam int unsigned SlotOffsetW = 7;  // bytes in a slot window
  localparam int unsigned SlotFieldW = REG_ADDR_W - SlotOffsetW;
  localparam int unsigned FlagCount = 6;

  localparam logic [SlotFieldW-1:0] SlotFirst = SlotFieldW'(SLOT_BASE >> SlotOffsetW);
  localparam int unsigned SlotLimit = 32'(SLOT_BASE) + SLOT_COUNT * 32'(SLOT_STRIDE);
  localparam logic [SlotFieldW-1:0] SlotEnd = SlotFieldW'(SlotLimit >> SlotOffsetW);

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_REQUEST,  // slot request raised, waiting for ready
    ACCESS_WAIT      // slot request taken, waiting for the response
  } access_state_e;

  // Unit that carries out a slot access
  typedef enum logic [1:0] {
    TARGET_SCHED,
    TARGET_LOOP,
    TARGET_BSYNC,
    TARGET_ATT
  } target_e;

  // CHANNEL HOLDING
  logic enable_q;
  logic aw_full_q, w_full_q, ar_full_q;
  logic write_busy_q, read_busy_q;
  reg_addr_t aw_addr_q, ar_addr_q;
  reg_data_t             w_data_q;
  logic      [StrbW-1:0] w_strb_q;

  logic aw_take, w_take, ar_take;
  logic write_start, read_start;
  logic aw_full_d, w_full_d, ar_full_d;
  logic write_busy_d, read_busy_d;
  logic awready_q, wready_q, arready_q;

  // The ready flops take the next values of the enable, holding and busy flags, so each ready is
  // high in exactly the cycles in which its channel register is free.
  assign s_axil_awready_o = awready_q;
  assign s_axil_wready_o  = wready_q;
  assign s_axil_arready_o = arready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      arready_q <= 1'b0;
    end else begin
      awready_q <= init_done_i && !aw_full_d && !write_busy_d;
      wready_q  <= init_done_i && !w_full_d && !write_busy_d;
      arready_q <= init_done_i && !ar_full_d && !read_busy_d;
    end
  end

  always_comb begin
    aw_full_d = aw_full_q;
    w_full_d  = w_full_q;
    ar_full_d = ar_full_q;
    if (aw_take) begin
      aw_full_d = 1'b1;
    end else if (write_start) begin
      aw_full_d = 1'b0;
    end
    if (w_take) begin
      w_full_d = 1'b1;
    end else if (write_start) begin
      w_full_d = 1'b0;
    end
    if (ar_take) begin
      ar_full_d = 1'b1;
    end else if (read_start) begin
      ar_full_d = 1'b0;
    end
  end

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take  = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q  <= 1'b0;
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      ar_full_q <= 1'b0;
      aw_addr_q <= '0;
      ar_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
    end else begin
      enable_q  <= init_done_i;
      aw_full_q <= aw_full_d;
      w_full_q  <= w_full_d;
      ar_full_q <= ar_full_d;
      if (aw_take) begin
        aw_addr_q <= s_axil_awaddr_i;
      end
      if (w_take) begin
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      if (ar_take) begin
        ar_addr_q <= s_axil_araddr_i;
      end
    end
  end

  // ACCESS SELECTION
  access_state_e state_d, state_q;
  logic      engine_free;
  reg_addr_t addr;
  logic      write_ready;

  assign engine_free = state_q == ACCESS_IDLE;
  assign write_ready = aw_full_q && w_full_q;
  // A write and a read ready together are taken write first
  assign write_start = engine_free && write_ready;
  assign read_start  = engine_free && !write_ready && ar_full_q;
  assign addr        = write_ready ? aw_addr_q : ar_addr_q;

  // ADDRESS DECODE
  logic                   misaligned;
  logic                   in_slots;
  logic [ SlotFieldW-1:0] slot_field;
  logic [     SLOT_W-1:0] slot;
  logic [SlotOffsetW-1:0] slot_offset;
  logic                   slot_context;
  logic [ CTX_ADDR_W-1:0] slot_word;
  logic                   slot_hi;
  logic                   slot_ctrl;
  logic                   slot_status_hit;
  logic                   slot_flags_hit;
  logic                   slot_unit;  // register of the loops or bit synchronization
  logic                   slot_loop;
  logic [            3:0] unit_word;
  logic                   in_units;
  logic                   in_att;     // attitude registers and pair table
  logic [            9:0] att_index;  // word index from ATT_CTRL

  assign misaligned      = addr[1:0] != 2'b00;
  assign slot_field      = addr[REG_ADDR_W-1:SlotOffsetW];
  assign in_slots        = slot_field >= SlotFirst && slot_field < SlotEnd;
  assign slot            = SLOT_W'(slot_field - SlotFirst);
  assign slot_offset     = addr[SlotOffsetW-1:0];
  assign slot_context    = slot_offset < SlotOffsetW'(ADDR_SLOT_CTRL);
  assign slot_word       = slot_offset[5:3];
  assign slot_hi         = slot_offset[2];
  assign slot_ctrl       = slot_offset == SlotOffsetW'(ADDR_SLOT_CTRL);
  assign slot_status_hit = slot_offset == SlotOffsetW'(ADDR_SLOT_STATUS);
  assign slot_flags_hit  = slot_offset == SlotOffsetW'(ADDR_SLOT_FLAGS);
  assign slot_unit       = slot_offset >= SlotOffsetW'(ADDR_SLOT_LOOP);
  assign slot_loop       = slot_offset < SlotOffsetW'(ADDR_SLOT_BSYNC);
  assign in_units        = addr >= UNIT_REGS_BASE && addr < UNIT_REGS_END;
  assign in_att          = (addr[REG_ADDR_W-1:6] == ADDR_ATT_CTRL[REG_ADDR_W-1:6])
                        || (addr >= ATT_PAIR_BASE
                            && addr < ATT_PAIR_BASE + reg_addr_t'(ATT_PAIR_COUNT) * ATT_PAIR_STRIDE);
  assign att_index       = 10'((addr - ADDR_ATT_CTRL) >> 2);

  // Word index inside the unit's part of the window
  always_comb begin
    if (slot_loop) begin
      unit_word = 4'((slot_offset - SlotOffsetW'(ADDR_SLOT_LOOP)) >> 2);
    end else begin
      unit_word = 4'((slot_offset - SlotOffsetW'(ADDR_SLOT_BSYNC)) >> 2);
    end
  end

  // Byte lanes with a low strobe count as zero for commands and W1C
  reg_data_t write_lanes;

  always_comb begin
    for (int lane = 0; lane < StrbW; lane++) begin
      write_lanes[8*lane+:8] = w_strb_q[lane] ? w_data_q[8*lane+:8] : 8'h00;
    end
  end

  // SLOT COMMANDS
  logic     command_valid;
  slot_op_e command_op;

  always_comb begin
    command_valid = 1'b1;
    command_op    = SLOT_OP_ARM;
    unique case (write_lanes)
      reg_data_t'(1) << SLOT_CTRL_ARM_LSB:         command_op = SLOT_OP_ARM;
      reg_data_t'(1) << SLOT_CTRL_DISABLE_LSB:     command_op = SLOT_OP_DISABLE;
      reg_data_t'(1) << SLOT_CTRL_COMMIT_RATE_LSB: command_op = SLOT_OP_COMMIT_RATE;
      reg_data_t'(1) << SLOT_CTRL_COMMIT_MODE_LSB: command_op = SLOT_OP_COMMIT_MODE;
      default:                                     command_valid = 1'b0;
    endcase
  end

  // SLOT STATUS VIEW
  slot_status_t selected_status;
  reg_data_t    status_word;
  reg_data_t    flags_word;

  assign selected_status = (slot < SLOT_W'(NUM_SLOT)) ? slot_status_i[slot] : '0;

  always_comb begin
    status_word = '0;
    status_word[SLOT_STATUS_STATE_LSB+:SLOT_STATUS_STATE_W] = selected_status.state;
    status_word[SLOT_STATUS_GENERATION_LSB+:SLOT_STATUS_GENERATION_W] = selected_status.generation;
    status_word[SLOT_STATUS_RATE_PENDING_LSB] = selected_status.rate_pending;
    status_word[SLOT_STATUS_MODE_PENDING_LSB] = selected_status.mode_pending;

    flags_word = '0;
    flags_word[SLOT_FLAGS_START_MISSED_LSB] = selected_status.start_missed;
    flags_word[SLOT_FLAGS_RATE_LATE_LSB] = selected_status.rate_late;
    flags_word[SLOT_FLAGS_MODE_LATE_LSB] = selected_status.mode_late;
    flags_word[SLOT_FLAGS_REFUSED_LSB] = selected_status.refused;
    flags_word[SLOT_FLAGS_FAULT_LSB] = selected_status.fault;
    flags_word[SLOT_FLAGS_RESYNC_LOST_LSB] = selected_status.resync;
  end

  // ACCESS CLASSES
  logic slot_access;  // carried out by the scheduler, the loops or bit synchronization
  target_e slot_target;
  logic local_slot;  // slot STATUS, FLAGS or a refused slot access
  logic local_error;
  logic regs_write, regs_read;
  logic regs_error;
  reg_data_t regs_rdata;
  logic units_write, units_read;
  logic units_error;
  reg_data_t units_rdata;

  always_comb begin
    slot_access = 1'b0;
    local_slot  = 1'b0;
    local_error = 1'b0;
    if (misaligned) begin
      local_slot  = 1'b1;
      local_error = 1'b1;
    end else if (in_slots) begin
      local_slot = 1'b1;
      if (slot_context) begin
        if (!write_ready) begin
          slot_access = 1'b1;
        end else if (slot_word < CTX_ADDR_W'(SLOT_CTX_WRITABLE_WORDS)) begin
          slot_access = 1'b1;
        end else begin
          local_error = 1'b1;
        end
      end else if (slot_ctrl) begin
        if (!write_ready) begin
          local_error = 1'b0;
        end else if (command_valid) begin
          slot_access = 1'b1;
        end else begin
          local_error = 1'b1;
        end
      end else if (slot_status_hit) begin
        local_error = write_ready;
      end else if (slot_unit) begin
        // The units take whole words only, so a write with a strobe low is refused here
        if (write_ready && (w_strb_q != '1)) begin
          local_error = 1'b1;
        end else begin
          slot_access = 1'b1;
        end
      end else if (!slot_flags_hit) begin
        local_error = 1'b1;
      end
      if (slot_access) begin
        local_slot = 1'b0;
      end
    end else if (in_att) begin
      if (write_ready && (w_strb_q != '1)) begin
        local_slot  = 1'b1;
        local_error = 1'b1;
      end else begin
        slot_access = 1'b1;
      end
    end
  end

  always_comb begin
    slot_target = TARGET_SCHED;
    if (slot_unit) begin
      slot_target = slot_loop ? TARGET_LOOP : TARGET_BSYNC;
    end
    if (in_att) begin
      slot_target = TARGET_ATT;
    end
  end

  // Outside the slot windows only a misaligned address is refused ahead of the register files,
  // which keeps the slot checks off their write enables
  assign regs_write  = write_start && !misaligned && !in_slots && !in_units && !in_att;
  assign regs_read   = read_start && !misaligned && !in_slots && !in_units && !in_att;
  assign units_write = write_start && !misaligned && in_units;
  assign units_read  = read_start && !misaligned && in_units;

  // SLOT REQUEST
  ctx_rate_a_t staging_rate_a;
  ctx_rate_b_t staging_rate_b;
  ctx_mode_t   staging_mode;

  slot_req_t request_d, request_q;
  unit_req_t unit_request_d, unit_request_q;
  target_e target_d, target_q;
  logic request_write_d, request_write_q;  // the slot access answers a write
  logic      target_ready;
  logic      response_valid;
  logic      response_error;
  reg_data_t response_data;

  always_comb begin
    unique case (target_q)
      TARGET_LOOP: begin
        target_ready   = loop_req_ready_i;
        response_valid = loop_rsp_i.valid;
        response_error = loop_rsp_i.error;
        response_data  = loop_rsp_i.rdata;
      end
      TARGET_BSYNC: begin
        target_ready   = bsync_req_ready_i;
        response_valid = bsync_rsp_i.valid;
        response_error = bsync_rsp_i.error;
        response_data  = bsync_rsp_i.rdata;
      end
      TARGET_ATT: begin
        target_ready   = att_req_ready_i;
        response_valid = att_rsp_i.valid;
        response_error = att_rsp_i.error;
        response_data  = att_rsp_i.rdata;
      end
      default: begin
        target_ready   = slot_req_ready_i;
        response_valid = slot_rsp_i.valid;
        response_error = slot_rsp_i.error;
        response_data  = slot_rsp_i.rdata;
      end
    endcase
    response_valid = response_valid && !engine_free;
  end

  always_comb begin
    state_d         = state_q;
    request_d       = request_q;
    unit_request_d  = unit_request_q;
    target_d        = target_q;
    request_write_d = request_write_q;

    if ((write_start || read_start) && slot_access && (slot_target != TARGET_SCHED)) begin
      state_d              = ACCESS_REQUEST;
      request_write_d      = write_start;
      target_d             = slot_target;
      unit_request_d.valid = 1'b1;
      unit_request_d.slot  = in_att ? att_index[9:4] : slot;
      unit_request_d.word  = in_att ? att_index[3:0] : unit_word;
      unit_request_d.write = write_start;
      unit_request_d.wdata = write_start ? w_data_q : '0;
    end

    if ((write_start || read_start) && slot_access && (slot_target == TARGET_SCHED)) begin
      state_d         = ACCESS_REQUEST;
      request_write_d = write_start;
      target_d        = TARGET_SCHED;
      request_d.valid = 1'b1;
      request_d.slot  = slot;
      request_d.word  = slot_word;
      request_d.hi    = slot_hi;
      request_d.wdata = w_data_q;
      request_d.strb  = w_strb_q;
      if (!write_start) begin
        request_d.op    = SLOT_OP_READ;
        request_d.wdata = '0;
        request_d.strb  = '0;
      end else if (slot_ctrl) begin
        request_d.op   = command_op;
        request_d.word = '0;
        request_d.hi   = 1'b0;
        request_d.strb = '0;
      end else begin
        request_d.op = SLOT_OP_WRITE;
      end
      request_d.rate_a = staging_rate_a;
      request_d.rate_b = staging_rate_b;
      request_d.mode   = staging_mode;
    end

    if (state_q == ACCESS_REQUEST && target_ready) begin
      state_d              = ACCESS_WAIT;
      request_d.valid      = 1'b0;
      unit_request_d.valid = 1'b0;
    end

    // The response may come in the cycle the request is taken
    if (response_valid) begin
      state_d              = ACCESS_IDLE;
      request_d.valid      = 1'b0;
      unit_request_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ACCESS_IDLE;
      request_q       <= '0;
      unit_request_q  <= '0;
      target_q        <= TARGET_SCHED;
      request_write_q <= 1'b0;
    end else begin
      state_q         <= state_d;
      request_q       <= request_d;
      unit_request_q  <= unit_request_d;
      target_q        <= target_d;
      request_write_q <= request_write_d;
    end
  end

  assign slot_req_o = request_q;

  // Each unit has its own request valid flop, so no decode sits behind the ports
  logic loop_valid_q;
  logic bsync_valid_q;
  logic att_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q  <= 1'b0;
      bsync_valid_q <= 1'b0;
      att_valid_q   <= 1'b0;
    end else begin
      loop_valid_q  <= unit_request_d.valid && (target_d == TARGET_LOOP);
      bsync_valid_q <= unit_request_d.valid && (target_d == TARGET_BSYNC);
      att_valid_q   <= unit_request_d.valid && (target_d == TARGET_ATT);
    end
  end

  always_comb begin
    loop_req_o        = unit_request_q;
    loop_req_o.valid  = loop_valid_q;
    bsync_req_o       = unit_request_q;
    bsync_req_o.valid = bsync_valid_q;
    att_req_o         = unit_request_q;
    att_req_o.valid   = att_valid_q;
  end

  // SLOT FLAG CLEAR
  slot_clear_t clear_q;
  logic [FlagCount-1:0] clear_mask;

  // The clear mask follows the flag order of slot_status_t, start_missed in the top bit.
  assign clear_mask = {
    write_lanes[SLOT_FLAGS_START_MISSED_LSB],
    write_lanes[SLOT_FLAGS_RATE_LATE_LSB],
    write_lanes[SLOT_FLAGS_MODE_LATE_LSB],
    write_lanes[SLOT_FLAGS_REFUSED_LSB],
    write_lanes[SLOT_FLAGS_FAULT_LSB],
    write_lanes[SLOT_FLAGS_RESYNC_LOST_LSB]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q.valid <= write_start && in_slots && !misaligned && slot_flags_hit;
      clear_q.slot  <= slot;
      clear_q.clear <= clear_mask;
    end
  end

  assign slot_clear_o = clear_q;

  // RESPONSES
  logic bvalid_q, rvalid_q;
  logic [1:0] bresp_q, rresp_q;
  reg_data_t rdata_q;
  reg_data_t local_rdata;
  logic      access_error;

  always_comb begin
    write_busy_d = write_busy_q;
    read_busy_d  = read_busy_q;
    if (write_start) begin
      write_busy_d = 1'b1;
    end else if (bvalid_q && s_axil_bready_i) begin
      write_busy_d = 1'b0;
    end
    if (read_start) begin
      read_busy_d = 1'b1;
    end else if (rvalid_q && s_axil_rready_i) begin
      read_busy_d = 1'b0;
    end
  end

  always_comb begin
    local_rdata  = in_units ? units_rdata : regs_rdata;
    access_error = in_units ? units_error : regs_error;
    if (local_slot) begin
      access_error = local_error;
      if (slot_status_hit) begin
        local_rdata = status_word;
      end else if (slot_flags_hit) begin
        local_rdata = flags_word;
      end else begin
        local_rdata = '0;
      end
      if (local_error) begin
        local_rdata = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q     <= 1'b0;
      bresp_q      <= RESP_OKAY;
      rvalid_q     <= 1'b0;
      rresp_q      <= RESP_OKAY;
      rdata_q      <= '0;
      write_busy_q <= 1'b0;
      read_busy_q  <= 1'b0;
    end else begin
      // Write side
      write_busy_q <= write_busy_d;
      if (write_start && !slot_access) begin
        bvalid_q <= 1'b1;
        bresp_q  <= access_error ? RESP_SLVERR : RESP_OKAY;
      end else if (response_valid && request_write_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= response_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end

      // Read side
      read_busy_q <= read_busy_d;
      if (read_start && !slot_access) begin
        rvalid_q <= 1'b1;
        rresp_q  <= access_error ? RESP_SLVERR : RESP_OKAY;
        rdata_q  <= local_rdata;
      end else if (response_valid && !request_write_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= response_error ? RESP_SLVERR : RESP_OKAY;
        rdata_q  <= response_error ? '0 : response_data;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o  = rresp_q;
  assign s_axil_rdata_o  = rdata_q;

  // REGISTER FILE
  lmk_csr_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (regs_write),
      .read_i        (regs_read),
      .addr_i        (addr),
      .wdata_i       (w_data_q),
      .wstrb_i       (w_strb_q),
      .error_o       (regs_error),
      .rdata_o       (regs_rdata),
      .fe_cfg_o      (fe_cfg_o),
      .dfe_cfg_o     (dfe_cfg_o),
      .dfe_status_i  (dfe_status_i),
      .sched_cfg_o   (sched_cfg_o),
      .sched_status_i(sched_status_i),
      .tbase_cfg_o   (tbase_cfg_o),
      .tbase_status_i(tbase_status_i),
      .rec_cfg_o     (rec_cfg_o),
      .rec_status_i  (rec_status_i),
      .aid_cfg_o     (aid_cfg_o),
      .aid_status_i  (aid_status_i),
      .aid_clear_o   (aid_clear_o),
      .rate_a_o      (staging_rate_a),
      .rate_b_o      (staging_rate_b),
      .mode_o        (staging_mode),
      .irq_set_i     (irq_set_i),
      .irq_o         (irq_o)
  );

  lmk_csr_units u_units (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (units_write),
      .read_i        (units_read),
      .addr_i        (addr),
      .wdata_i       (w_data_q),
      .wstrb_i       (w_strb_q),
      .error_o       (units_error),
      .rdata_o       (units_rdata),
      .loop_cfg_o    (loop_cfg_o),
      .bsync_cfg_o   (bsync_cfg_o),
      .snap_cfg_o    (snap_cfg_o),
      .snap_status_i (snap_status_i),
      .acq_cfg_o     (acq_cfg_o),
      .acq_status_i  (acq_status_i),
      .clone_o       (clone_o),
      .clone_status_i(clone_status_i)
  );

  // Protection bits are not used by this slave
  logic unused;
  assign unused = ^{s_axil_awprot_i, s_axil_arprot_i};

  // ASSERTIONS
  `LMK_ASSERT_HANDSHAKE(a_b_held, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_r_held, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rresp_o, s_axil_rdata_o
                        }, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_slot_req_held, slot_req_o.valid, slot_req_ready_i, slot_req_o, clk_i,
                        rst_ni)
  `LMK_ASSERT(a_aw_stable, s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable
                           (s_axil_awaddr_i), clk_i, rst_ni)
  `LMK_ASSERT(a_w_stable, s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i && $stable
                          ({s_axil_wdata_i, s_axil_wstrb_i}), clk_i, rst_ni)
  `LMK_ASSERT(a_ar_stable, s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable
                           (s_axil_araddr_i), clk_i, rst_ni)
  `LMK_ASSERT(a_awready_view, s_axil_awready_o == (enable_q && !aw_full_q && !write_busy_q), clk_i,
              rst_ni)
  `LMK_ASSERT(a_wready_view, s_axil_wready_o == (enable_q && !w_full_q && !write_busy_q), clk_i,
              rst_ni)
  `LMK_ASSERT(a_arready_view, s_axil_arready_o == (enable_q && !ar_full_q && !read_busy_q), clk_i,
              rst_ni)
  `LMK_ASSERT(
      a_unit_valid_view,
      {loop_valid_q, bsync_valid_q} == {unit_request_q.valid && (target_q == TARGET_LOOP), unit_request_q.valid && (target_q == TARGET_BSYNC)},
      clk_i, rst_ni)
  `LMK_ASSERT(a_no_ready_before_init,
              !enable_q |-> !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o), clk_i,
              rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_loop_req_held, loop_req_o.valid, loop_req_ready_i, loop_req_o, clk_i,
                        rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_bsync_req_held, bsync_req_o.valid, bsync_req_ready_i, bsync_req_o, clk_i,
                        rst_ni)
  `LMK_ASSERT(a_rsp_expected, slot_rsp_i.valid |-> !engine_free && target_q == TARGET_SCHED, clk_i,
              rst_ni)
  `LMK_ASSERT(a_loop_rsp_expected, loop_rsp_i.valid |-> !engine_free && target_q == TARGET_LOOP,
              clk_i, rst_ni)
  `LMK_ASSERT(a_att_rsp_expected, att_rsp_i.valid |-> !engine_free && target_q == TARGET_ATT,
              clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_att_req_held, att_req_o.valid, att_req_ready_i, att_req_o, clk_i, rst_ni)
  `LMK_ASSERT(a_bsync_rsp_expected, bsync_rsp_i.valid |-> !engine_free && target_q == TARGET_BSYNC,
              clk_i, rst_ni)
  `LMK_ASSERT(a_request_in_state,
              slot_req_o.valid == (state_q == ACCESS_REQUEST && target_q == TARGET_SCHED), clk_i,
              rst_ni)
  `LMK_ASSERT(a_unit_request_in_state,
              unit_request_q.valid == (state_q == ACCESS_REQUEST && target_q != TARGET_SCHED),
              clk_i, rst_ni)
  `LMK_ASSERT(a_unit_word_range, loop_req_o.valid |-> loop_req_o.word < 4'(SLOT_LOOP_WORDS), clk_i,
              rst_ni)
  `LMK_ASSERT(a_slot_write_b_after_rsp,
              slot_rsp_i.valid && request_write_q |=> s_axil_bvalid_o && !$past(s_axil_bvalid_o),
              clk_i, rst_ni)
  `LMK_ASSERT(a_one_start, !(write_start && read_start), clk_i, rst_ni)
  // A write executes on the cycle after its later channel handshake, in either order, unless a
  // slot read still holds the engine
  `LMK_ASSERT(a_write_after_handshakes,
              (aw_take || w_take) && aw_full_d && w_full_d |=> write_start || !engine_free, clk_i,
              rst_ni)
  `LMK_ASSERT(a_local_write_b, write_start && !slot_access |=> s_axil_bvalid_o, clk_i, rst_ni)
  `LMK_ASSERT(a_slot_range, in_slots |-> (slot < SLOT_W'(NUM_SLOT)), clk_i, rst_ni)
  `LMK_ASSERT(a_slot_req_range, slot_req_o.valid |-> (slot_req_o.slot < SLOT_W'(NUM_SLOT)), clk_i,
              rst_ni)
  `LMK_ASSERT(a_b_only_when_busy, s_axil_bvalid_o |-> write_busy_q, clk_i, rst_ni)
  `LMK_ASSERT(a_r_only_when_busy, s_axil_rvalid_o |-> read_busy_q, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_ready_known, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o}, clk_i,
                    rst_ni)
  `LMK_ASSERT_KNOWN(a_valid_known, {s_axil_bvalid_o, s_axil_rvalid_o, slot_req_o.valid,
                                    slot_clear_o.valid}, clk_i, rst_ni)
  `LMK_COVER(c_data_before_address, aw_take && w_full_q, clk_i, rst_ni)
  `LMK_COVER(c_address_before_data, w_take && aw_full_q, clk_i, rst_ni)
  `LMK_COVER(c_read_write_same_cycle, aw_full_q && w_full_q && ar_full_q && engine_free, clk_i,
             rst_ni)
  `LMK_COVER(c_rsp_with_ready, state_q == ACCESS_REQUEST && slot_req_ready_i && slot_rsp_i.valid,
             clk_i, rst_ni)
  `LMK_COVER(c_slot_refused, slot_rsp_i.valid && slot_rsp_i.error, clk_i, rst_ni)
  `LMK_COVER(c_loop_access, loop_rsp_i.valid && !engine_free, clk_i, rst_ni)
  `LMK_COVER(c_bsync_access, bsync_rsp_i.valid && !engine_free, clk_i, rst_ni)

endmodule
