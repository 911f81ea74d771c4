// Two copies of the aiding record on the same inputs, for the reset value of the generation tags.
module lmk_loop_record_tag_equiv
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  core_req_i,
    input logic                                  core_we_i,
    input logic    [  SLOT_W-1:0]                core_addr_i,
    input logic                                  clearing_i,
    input logic                                  copy_i,
    input logic                                  port_free_i,
    input aid_wr_t                               aid_wr_i,
    input logic    [NUM_SLOT-1:0][AID_GEN_W-1:0] aid_gen_i,
    input logic    [  SLOT_W-1:0]                window_slot_i,
    input logic                                  enable_write_i,
    input logic    [  SLOT_W-1:0]                enable_slot_i,
    input logic                                  enable_value_i
);

  localparam int unsigned RECORD_DEPTH = 64;

  // COPIES
  // The proof script changes the reset value of the tags in u_gate only.
  logic        gold_ready;
  aid_record_t gold_record;
  logic        gold_read_enable;
  logic        gold_read_valid;
  logic        gold_window_enable;
  logic        gold_window_valid;
  logic        gate_ready;
  aid_record_t gate_record;
  logic        gate_read_enable;
  logic        gate_read_valid;
  logic        gate_window_enable;
  logic        gate_window_valid;

  lmk_loop_record u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_req_i     (core_req_i),
      .core_we_i      (core_we_i),
      .core_addr_i    (core_addr_i),
      .clearing_i     (clearing_i),
      .copy_i         (copy_i),
      .port_free_i    (port_free_i),
      .aid_wr_i       (aid_wr_i),
      .aid_wr_ready_o (gold_ready),
      .aid_gen_i      (aid_gen_i),
      .read_record_o  (gold_record),
      .read_enable_o  (gold_read_enable),
      .read_valid_o   (gold_read_valid),
      .window_slot_i  (window_slot_i),
      .window_enable_o(gold_window_enable),
      .window_valid_o (gold_window_valid),
      .enable_write_i (enable_write_i),
      .enable_slot_i  (enable_slot_i),
      .enable_value_i (enable_value_i)
  );

  lmk_loop_record u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_req_i     (core_req_i),
      .core_we_i      (core_we_i),
      .core_addr_i    (core_addr_i),
      .clearing_i     (clearing_i),
      .copy_i         (copy_i),
      .port_free_i    (port_free_i),
      .aid_wr_i       (aid_wr_i),
      .aid_wr_ready_o (gate_ready),
      .aid_gen_i      (aid_gen_i),
      .read_record_o  (gate_record),
      .read_enable_o  (gate_read_enable),
      .read_valid_o   (gate_read_valid),
      .window_slot_i  (window_slot_i),
      .window_enable_o(gate_window_enable),
      .window_valid_o (gate_window_valid),
      .enable_write_i (enable_write_i),
      .enable_slot_i  (enable_slot_i),
      .enable_value_i (enable_value_i)
  );

  // POWER-ON STATE
  // Both copies wake up with the same record RAM and read registers, which have no reset, and the
  // first cycle is in reset. Later resets may come at any time.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (u_gold.record_q == u_gate.record_q);
      assume (u_gold.u_ram.g_flops.rdata_q == u_gate.u_ram.g_flops.rdata_q);
    end
  end

  // OUTPUTS
  always_comb begin
    p_ready: assert (gold_ready == gate_ready);
    p_record: assert (gold_record == gate_record);
    p_read_enable: assert (gold_read_enable == gate_read_enable);
    p_read_valid: assert (gold_read_valid == gate_read_valid);
    p_window_enable: assert (gold_window_enable == gate_window_enable);
    p_window_valid: assert (gold_window_valid == gate_window_valid);
  end

  // LEMMAS
  // The copies may differ only in the tags of records not yet written.
  always_comb begin
    l_written: assert (u_gold.written_q == u_gate.written_q);
    l_enable: assert (u_gold.enable_q == u_gate.enable_q);
    l_valid: assert (u_gold.valid_q == u_gate.valid_q);
    l_read: assert (u_gold.read_q == u_gate.read_q);
    l_read_slot: assert (u_gold.read_slot_q == u_gate.read_slot_q);
    l_enable_snap: assert (u_gold.enable_snap_q == u_gate.enable_snap_q);
    l_valid_snap: assert (u_gold.valid_snap_q == u_gate.valid_snap_q);
    l_record: assert (u_gold.record_q == u_gate.record_q);
    l_rdata: assert (u_gold.u_ram.g_flops.rdata_q == u_gate.u_ram.g_flops.rdata_q);
  end

  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_slot
    always_comb begin
      l_tag: assert (!u_gold.written_q[slot] ||
                     (u_gold.tag_gen_q[slot] == u_gate.tag_gen_q[slot]));
    end
  end

  for (genvar word = 0; word < RECORD_DEPTH; word++) begin : g_word
    always_comb begin
      if (!started_q) begin
        assume (u_gold.u_ram.g_flops.mem_q[word] == u_gate.u_ram.g_flops.mem_q[word]);
      end
      l_ram: assert (u_gold.u_ram.g_flops.mem_q[word] == u_gate.u_ram.g_flops.mem_q[word]);
    end
  end

endmodule
