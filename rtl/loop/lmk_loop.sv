// Hardware tracking loops behind the dump bus.
module lmk_loop
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  dump_t        dump_i,           // dump bus
    input  logic         dump_take_i,      // dump_i is transferred in this cycle
    input  clone_event_t clone_i,
    input  loop_cfg_t    cfg_i,
    output rate_commit_t commit_o,
    input  logic         commit_ready_i,
    input  commit_rsp_t  commit_rsp_i,
    input  unit_req_t    reg_req_i,
    output logic         reg_req_ready_o,
    output unit_rsp_t    reg_rsp_o,
    output logic         init_done_o,      // per-slot RAM cleared after reset
    output logic         lock_lost_o,      // one-cycle pulse, interrupt bit LOCK
    output logic         overflow_o,       // one-cycle pulse per dump dropped by a full queue
    output logic [NUM_SLOT-1:0] slot_lock_o,  // phase-lock flag of each slot's state
    input  aid_wr_t      aid_wr_i,         // drain port of the aiding intake
    output logic         aid_wr_ready_o,
    input  logic [NUM_SLOT-1:0][AID_GEN_W-1:0] aid_gen_i,  // present aiding generation of each slot
    input  aid_cfg_t     aid_cfg_i,
    output logic         aid_stale_o       // one-cycle pulse, interrupt bit AID_STALE
);

  import lmk_loop_pkg::*;

  `include "lmk_assert.svh"

  // The single-port macro has no depth below 256, so slots use the first 48 rows.
  localparam int unsigned STATE_DEPTH = 64;
  localparam int unsigned STATE_ADDR_W = 6;
  localparam int unsigned STATE_W = $bits(loop_state_t);
  localparam int unsigned TILE_W = 64;  // width of the state RAM's macro
  localparam int unsigned RAM_W = (STATE_W / TILE_W) * TILE_W;
  localparam int unsigned EXTRA_W = STATE_W - RAM_W;
  localparam int unsigned LOOP_WORDS = 8;

  // QUEUE
  logic        queue_pop;
  logic        queue_empty;
  loop_entry_t queue_entry;

  lmk_loop_queue u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dump_i     (dump_i),
      .dump_take_i(dump_take_i),
      .pop_i      (queue_pop),
      .empty_o    (queue_empty),
      .entry_o    (queue_entry),
      .overflow_o (overflow_o)
  );

  // CORE
  logic                     core_req;
  logic                     core_we;
  logic        [SLOT_W-1:0] core_addr;
  loop_state_t              core_wdata;
  loop_state_t              state_rdata;
  logic                     core_ready;
  logic                     refused;
  logic        [SLOT_W-1:0] refused_slot;
  logic                     lost;
  logic        [SLOT_W-1:0] lost_slot;
  aid_record_t              record;
  logic                     record_enable;
  logic                     record_valid;
  logic                     record_copy;
  logic                     clearing;
  logic                     stale;

  lmk_loop_core u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .queue_empty_i   (queue_empty),
      .queue_pop_o     (queue_pop),
      .queue_entry_i   (queue_entry),
      .clone_i         (clone_i),
      .record_i        (record),
      .aid_enable_i    (record_enable),
      .aid_valid_i     (record_valid),
      .aid_cfg_i       (aid_cfg_i),
      .record_copy_o   (record_copy),
      .clearing_o      (clearing),
      .ram_req_o       (core_req),
      .ram_we_o        (core_we),
      .ram_addr_o      (core_addr),
      .ram_wdata_o     (core_wdata),
      .ram_rdata_i     (state_rdata),
      .init_done_o     (init_done_o),
      .host_ready_o    (core_ready),
      .commit_o        (commit_o),
      .commit_ready_i  (commit_ready_i),
      .commit_rsp_i    (commit_rsp_i),
      .refused_o       (refused),
      .refused_slot_o  (refused_slot),
      .lock_lost_o     (lost),
      .lock_lost_slot_o(lost_slot),
      .aid_stale_o     (stale)
  );

  // LOSS AND STALE PULSES
  // The port pulses follow the state write-back by one cycle, so they leave registers.
  logic lock_lost_q;
  logic aid_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_lost_q <= 1'b0;
      aid_stale_q <= 1'b0;
    end else begin
      lock_lost_q <= lost;
      aid_stale_q <= stale;
    end
  end

  assign lock_lost_o = lock_lost_q;
  assign aid_stale_o = aid_stale_q;

  // STATE RAM
  // Window reads take the port in cycles the core leaves free.
  logic               host_take;
  logic               ram_req;
  logic               ram_we;
  logic [ SLOT_W-1:0] ram_addr;
  logic [STATE_W-1:0] ram_rdata;

  assign reg_req_ready_o = core_ready;
  assign host_take = reg_req_i.valid && reg_req_ready_o;
  assign ram_req = core_req || host_take;
  assign ram_we = core_req && core_we;
  assign ram_addr = core_req ? core_addr : reg_req_i.slot;

  // The state fills eleven macros and the bits past them sit in a small RAM of flops, because a
  // twelfth macro left the layout's power grid unable to reach six of them.
  lmk_ram_sp #(
      .DEPTH(STATE_DEPTH),
      .WIDTH(RAM_W)
  ) u_state (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (STATE_ADDR_W'(ram_addr)),
      .wdata_i(core_wdata[RAM_W-1:0]),
      .wmask_i({RAM_W{1'b1}}),
      .rdata_o(ram_rdata[RAM_W-1:0])
  );

  lmk_ram_sp #(
      .DEPTH(STATE_DEPTH),
      .WIDTH(EXTRA_W)
  ) u_state_extra (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (STATE_ADDR_W'(ram_addr)),
      .wdata_i(core_wdata[STATE_W-1:RAM_W]),
      .wmask_i({EXTRA_W{1'b1}}),
      .rdata_o(ram_rdata[STATE_W-1:RAM_W])
  );

  assign state_rdata = loop_state_t'(ram_rdata);

  // AIDING RECORDS
  logic                      read_q;
  logic      [   SLOT_W-1:0] read_slot_q;
  logic                      window_enable;
  logic                      window_valid;
  logic                      enable_write;

  assign enable_write = host_take && reg_req_i.write && (reg_req_i.word == 4'd6);

  lmk_loop_record u_record (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_req_i     (core_req),
      .core_we_i      (core_we),
      .core_addr_i    (core_addr),
      .clearing_i     (clearing),
      .copy_i         (record_copy),
      .port_free_i    (core_ready),
      .aid_wr_i       (aid_wr_i),
      .aid_wr_ready_o (aid_wr_ready_o),
      .aid_gen_i      (aid_gen_i),
      .read_record_o  (record),
      .read_enable_o  (record_enable),
      .read_valid_o   (record_valid),
      .window_slot_i  (read_slot_q),
      .window_enable_o(window_enable),
      .window_valid_o (window_valid),
      .enable_write_i (enable_write),
      .enable_slot_i  (reg_req_i.slot),
      .enable_value_i (reg_req_i.wdata[0])
  );

  // PHASE-LOCK FLAGS
  // A copy of each slot's phase-lock flag, written with the state.
  logic [NUM_SLOT-1:0] slot_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_lock_q <= '0;
    end else if (ram_we && (core_addr < SLOT_W'(NUM_SLOT))) begin
      slot_lock_q[core_addr] <= core_wdata.phase_lock;
    end
  end

  assign slot_lock_o = slot_lock_q;

  // STICKY LOSS AND REFUSED COUNTS
  logic [NUM_SLOT-1:0]                sticky_q;
  logic [NUM_SLOT-1:0][REFUSED_W-1:0] refused_q;
  logic                               clear_sticky;
  logic                               clear_refused;

  assign clear_sticky = host_take && reg_req_i.write && (reg_req_i.word == 4'd0) && reg_req_i.wdata[3];
  assign clear_refused = host_take && reg_req_i.write && (reg_req_i.word == 4'd7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q  <= '0;
      refused_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        if (lost && (lost_slot == SLOT_W'(slot))) begin
          sticky_q[slot] <= 1'b1;
        end else if (clear_sticky && (reg_req_i.slot == SLOT_W'(slot))) begin
          sticky_q[slot] <= 1'b0;
        end
        if (refused && (refused_slot == SLOT_W'(slot))) begin
          if (refused_q[slot] != '1) begin
            refused_q[slot] <= refused_q[slot] + 1'b1;
          end
        end else if (clear_refused && (reg_req_i.slot == SLOT_W'(slot))) begin
          refused_q[slot] <= '0;
        end
      end
    end
  end

  // WINDOW RESPONSES
  logic      [          3:0] read_word_q;
  logic                      read_write_q;
  unit_rsp_t                 rsp_q;
  logic      [         31:0] rdata;
  logic                      sticky;
  logic      [REFUSED_W-1:0] refused_count;
  logic      [AID_GEN_W-1:0] aid_gen;

  always_comb begin
    rdata = '0;
    sticky = 1'b0;
    refused_count = '0;
    aid_gen = '0;
    // Check the index before the read so that synthesis sees it bounded
    if (read_slot_q < SLOT_W'(NUM_SLOT)) begin
      sticky = sticky_q[read_slot_q];
      refused_count = refused_q[read_slot_q];
      aid_gen = aid_gen_i[read_slot_q];
    end
    unique case (read_word_q)
      4'd0: begin
        rdata[0] = state_rdata.phase_lock;
        rdata[1] = state_rdata.power_lock;
        rdata[2] = state_rdata.lost;
        rdata[3] = sticky;
        rdata[5:4] = state_rdata.stage;
        rdata[31:16] = state_rdata.timer;
      end
      4'd1: rdata[CN0_W-1:0] = state_rdata.cn0;
      4'd2: rdata = 32'(state_rdata.pll_disc);
      4'd3: rdata = 32'(state_rdata.fll_disc);
      4'd4: rdata = 32'(state_rdata.dll_disc);
      4'd5: rdata = 32'(state_rdata.amb);
      4'd6: begin
        rdata[0] = window_enable;
        rdata[1] = window_valid;
        rdata[2] = state_rdata.aid_applied;
        rdata[3] = state_rdata.aid_stale;
        rdata[15:8] = aid_gen;
      end
      4'd7: rdata[REFUSED_W-1:0] = refused_count;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_slot_q  <= '0;
      read_word_q  <= '0;
      read_write_q <= 1'b0;
      rsp_q        <= '0;
    end else begin
      read_q <= host_take;
      if (host_take) begin
        read_slot_q  <= reg_req_i.slot;
        read_word_q  <= reg_req_i.word;
        read_write_q <= reg_req_i.write;
      end
      rsp_q.valid <= read_q;
      rsp_q.error <= read_q && (read_word_q >= 4'(LOOP_WORDS));
      rsp_q.rdata <= (read_q && !read_write_q && (read_word_q < 4'(LOOP_WORDS))) ? rdata : '0;
    end
  end

  assign reg_rsp_o = rsp_q;

  // ASSERTIONS
  `LMK_ASSERT(WindowSlotInRange, host_take |-> reg_req_i.slot < SLOT_W'(NUM_SLOT), clk_i, rst_ni)
  `LMK_ASSERT(CoreSlotInRange, core_req |-> core_addr < SLOT_W'(NUM_SLOT), clk_i, rst_ni)
  `LMK_ASSERT(NoRequestBeforeInit, reg_req_ready_o |-> init_done_o, clk_i, rst_ni)
  `LMK_ASSERT(WindowAndCoreApart, host_take |-> !core_req, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(WindowResponseKnown, reg_rsp_o.valid, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(LockLostKnown, lock_lost_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(AidStaleKnown, aid_stale_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(AidReadyKnown, aid_wr_ready_o, clk_i, rst_ni)

endmodule
