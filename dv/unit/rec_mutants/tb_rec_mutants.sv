// Directed testbench of the error records that the record unit raises from its error latch.
module tb_rec_mutants;
  import lmk_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_cfg_pkg::*;

  localparam longint unsigned WATCHDOG_DEFAULT = 20_000;
  localparam logic [31:0] RING_BASE = 32'h0001_0000;
  localparam int unsigned RING_SIZE = 16;
  localparam int unsigned TYPE_ERROR = 6;  // record type code of the specification
  localparam int unsigned NO_SLOT = 8'hFF;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "lmk_watchdog.svh"

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // DUT
  logic [TIME_W-1:0] sample_count;
  logic [       8:0] error_pulse;
  rec_cfg_t          cfg;
  rec_status_t       status;
  logic              awvalid;
  logic [       3:0] awid;
  logic [      31:0] awaddr;
  logic [       7:0] awlen;
  logic              wvalid;
  logic [      63:0] wdata;
  logic              wlast;
  logic              bvalid;
  logic              bready;
  logic [       3:0] bid;

  lmk_rec dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dump_i         ('0),
      .dump_ready_o   (),
      .tbase_rec_i    ('0),
      .tbase_valid_i  (1'b0),
      .tbase_ready_o  (),
      .sync_rec_i     ('0),
      .sync_valid_i   (1'b0),
      .sync_ready_o   (),
      .acq_rec_i      ('0),
      .acq_valid_i    (1'b0),
      .acq_ready_o    (),
      .sample_count_i (sample_count),
      .error_i        (error_pulse),
      .cfg_i          (cfg),
      .status_o       (status),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awcache_o(),
      .m_axi_awprot_o (),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (2'b00),
      .rec_irq_o      (),
      .axi_error_o    (),
      .drop_o         ()
  );

  // BREADY as the top drives it, high out of reset
  assign bready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) sample_count <= 64'd5000;
    else sample_count <= sample_count + 1'b1;
  end

  // HOST MEMORY
  // Address and write channels are always ready. Each burst is answered OKAY after its last beat.
  logic [63:0] memory[logic [31:0]];
  logic [31:0] burst_addr[$];
  logic [ 3:0] burst_id[$];
  logic [ 3:0] answer_id[$];
  int unsigned beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      burst_addr.delete();
      burst_id.delete();
      answer_id.delete();
      beat = 0;
    end else begin
      if (awvalid) begin
        burst_addr.push_back(awaddr);
        burst_id.push_back(awid);
      end
      if (wvalid) begin
        if (burst_addr.size() == 0) begin
          fail("write beat without an address");
        end else begin
          memory[burst_addr[0] + 32'(8 * beat)] = wdata;
          beat++;
          if (wlast) begin
            void'(burst_addr.pop_front());
            answer_id.push_back(burst_id.pop_front());
            beat = 0;
          end
        end
      end
      if (bvalid && bready) void'(answer_id.pop_front());
      bvalid <= answer_id.size() > 0;
      bid <= (answer_id.size() > 0) ? answer_id[0] : '0;
    end
  end

  // The host reads every record as soon as it is written.
  always @(posedge clk) cfg.rd_index <= status.wr_index;

  // CHECKS
  function automatic logic [31:0] payload_word(input logic [31:0] address, input int word);
    logic [63:0] beat_value;
    beat_value = memory[address + 32'(16 + 8 * (word / 2))];
    return (word % 2 == 0) ? beat_value[31:0] : beat_value[63:32];
  endfunction

  int unsigned pulses[10];
  longint unsigned first_sample;

  initial begin
    int unsigned counted[10];
    int unsigned records;
    rst_n = 1'b0;
    error_pulse = '0;
    cfg = '0;
    cfg.base = RING_BASE;
    cfg.size = 16'(RING_SIZE);
    cfg.coal_count = 16'd1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cfg.enable = 1'b1;
    repeat (20) @(posedge clk);

    // Pulses of four codes, two of them repeated
    @(negedge clk);
    first_sample = sample_count;
    foreach (pulses[k]) pulses[k] = 0;
    for (int n = 0; n < 6; n++) begin
      logic [8:0] pattern;
      pattern = (n < 3) ? 9'b0_0000_0101 : ((n == 3) ? 9'b1_1000_0000 : 9'b0_0000_0001);
      error_pulse = pattern;
      for (int k = 0; k < 9; k++) if (pattern[k]) pulses[k + 1]++;
      @(negedge clk);
      error_pulse = '0;
      repeat (3) @(negedge clk);
    end
    repeat (400) @(posedge clk);

    // Every written record is an ERROR record of the specification's layout.
    records = status.wr_index;
    if (records == 0) fail("no error record reached the ring");
    foreach (counted[k]) counted[k] = 0;
    for (int r = 0; r < int'(records); r++) begin
      logic [31:0] address;
      logic [63:0] beat0;
      logic [63:0] beat1;
      address = RING_BASE + 32'(64 * (r % RING_SIZE));
      if (!memory.exists(address) || !memory.exists(address + 56)) begin
        fail($sformatf("record %0d not written in full", r));
        continue;
      end
      beat0 = memory[address];
      beat1 = memory[address + 8];
      if (beat0[7:0] != 8'(TYPE_ERROR)) fail($sformatf("record %0d type %0d", r, beat0[7:0]));
      if (beat0[15:8] != 8'(NO_SLOT)) fail($sformatf("record %0d slot %0h", r, beat0[15:8]));
      if (beat0[31:16] != 16'd0) fail($sformatf("record %0d flags %h, an ERROR record has none", r, beat0[31:16]));
      if (beat0[63:32] != 32'(r)) fail($sformatf("record %0d sequence %0d", r, beat0[63:32]));
      if (64'(beat1[47:0]) < first_sample || 64'(beat1[47:0]) > sample_count)
        fail($sformatf("record %0d sample time %0d outside %0d to %0d", r, beat1[47:0], first_sample, sample_count));
      if (beat1[63:48] < 16'd1 || beat1[63:48] > 16'd9) begin
        fail($sformatf("record %0d error code %0d", r, beat1[63:48]));
      end else begin
        if (payload_word(address, 0) == 0) fail($sformatf("record %0d stands for no pulse", r));
        counted[beat1[63:48]] += payload_word(address, 0);
      end
      for (int w = 1; w < 12; w++)
        if (payload_word(address, w) != 0)
          fail($sformatf("record %0d payload word %0d is %h", r, w, payload_word(address, w)));
    end
    for (int k = 1; k <= 9; k++)
      if (counted[k] != pulses[k]) fail($sformatf("code %0d: %0d pulses, records count %0d", k, pulses[k], counted[k]));

    $display("tb_rec_mutants: %0d error records checked", records);
    if (errors == 0) $display("TEST PASSED: unit_rec_mutants");
    else $display("TEST FAILED: unit_rec_mutants with %0d errors", errors);
    $finish;
  end

endmodule
