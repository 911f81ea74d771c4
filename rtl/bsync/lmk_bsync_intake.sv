// Dump capture and queue, state clear after reset, and the issue of dumps and register reads.
module lmk_bsync_intake
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_bsync_pkg::*;
#(
    localparam int unsigned ADDR_W = $clog2(NUM_SLOT)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Only the prompt of the totals and partials is used
    // verilator lint_off UNUSEDSIGNAL
    input  dump_t                                  dump_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                   dump_take_i,
    // verilator lint_off UNUSEDSIGNAL
    input  unit_req_t                              reg_req_i,        // the words are read-only
    // verilator lint_on UNUSEDSIGNAL
    output logic                                   reg_req_ready_o,
    input  logic      [PIPE_STEPS-1:0]             flight_valid_i,   // tokens in steps 1 to 5
    input  logic      [PIPE_STEPS-1:0][SLOT_W-1:0] flight_slot_i,
    output token_t                                 issue_o,
    output logic      [    SLOT_W-1:0]             read_slot_o,      // RAM reads of the issue
    output logic      [           2:0]             read_word_o,
    output logic                                   init_done_o,
    output logic      [    ADDR_W-1:0]             init_addr_o
);

  `include "lmk_assert.svh"

  // CAPTURE
  entry_t cap_d;
  entry_t cap_q;
  logic cap_valid_d;
  logic cap_valid_q;
  logic [DIGIT_W-1:0] cap_digits_q;  // epoch digit sum, for the epoch modulo 20
  entry_t push_entry;
  logic [MS_W-1:0] length_step;  // the integration length modulo 20

  assign cap_valid_d = dump_i.valid && dump_take_i &&
                       (dump_i.kind == DUMP_KIND_DUMP || dump_i.kind == DUMP_KIND_STATUS);

  always_comb begin
    cap_d = '0;
    cap_d.slot = dump_i.slot;
    cap_d.generation = dump_i.generation;
    cap_d.band = dump_i.band;
    cap_d.status = dump_i.kind == DUMP_KIND_STATUS;
    cap_d.first = dump_i.flags.first;
    cap_d.invalid = dump_i.flags.invalid;
    cap_d.partial_valid = dump_i.flags.partial_valid;
    cap_d.int_len = dump_i.int_len;
    cap_d.epoch = dump_i.epoch;
    cap_d.sample_time = dump_i.sample_time[SAMPLE_TIME_W-1:0];
    cap_d.ms_in_bit = dump_i.setting.ms_in_bit;
    cap_d.spacing = dump_i.setting.spacing;
    cap_d.wipe = dump_i.setting.wipe;
    cap_d.mode_hw = dump_i.setting.mode_hw;
    cap_d.prompt = dump_i.total.p_i;
    cap_d.prompt_partial = dump_i.partial.p_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
    end else begin
      cap_valid_q <= cap_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cap_valid_d) begin
      cap_q <= cap_d;
      cap_digits_q <= digit_sum(dump_i.epoch);
    end
  end

  assign length_step = (cap_q.int_len == LEN_W'(MS_IN_BIT)) ? '0 : MS_W'(cap_q.int_len);

  always_comb begin
    push_entry = cap_q;
    push_entry.residue = mod20_finish(cap_digits_q, cap_q.epoch[1:0]);
    // 2^32 is 0 mod 4 and 1 mod 5
    push_entry.residue_wrap = mod20_finish(cap_digits_q + 1'b1, cap_q.epoch[1:0]);
    push_entry.start_residue = sub20(push_entry.residue, length_step);
    push_entry.start_wrap = sub20(push_entry.residue_wrap, length_step);
    push_entry.position = sub20(cap_q.ms_in_bit, MS_W'(1));
    {push_entry.lane, push_entry.hist_word} = bin_place(push_entry.position);
  end

  // DUMP QUEUE
  entry_t head;
  logic   queue_full;
  logic   queue_valid;
  logic   pop;

  lmk_bsync_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .T    (entry_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cap_valid_q),
      .data_i (push_entry),
      .full_o (queue_full),
      .pop_i  (pop),
      .data_o (head),
      .valid_o(queue_valid)
  );

  // INITIALIZATION
  logic [ADDR_W-1:0] init_addr_q;
  logic              init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_addr_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      init_done_q <= init_addr_q == ADDR_W'(NUM_SLOT - 1);
    end
  end

  assign init_done_o = init_done_q;
  assign init_addr_o = init_addr_q;

  // ISSUE
  // A dump or register read enters when no earlier token of its slot is in flight.
  logic head_hazard;
  logic reg_hazard;  // a token of the request's slot will be in flight next cycle
  logic reg_slot_busy;  // a token of the request's slot is in flight
  logic reg_ready_d;
  logic reg_ready_q;
  logic reg_accept;

  always_comb begin
    head_hazard = 1'b0;
    reg_hazard = 1'b0;
    reg_slot_busy = 1'b0;
    for (int i = 0; i < PIPE_STEPS; i++) begin
      head_hazard |= flight_valid_i[i] && (flight_slot_i[i] == head.slot);
      reg_slot_busy |= flight_valid_i[i] && (flight_slot_i[i] == reg_req_i.slot);
    end
    // The token in the last step leaves before the accepting cycle.
    for (int i = 0; i < PIPE_STEPS - 1; i++) begin
      reg_hazard |= flight_valid_i[i] && (flight_slot_i[i] == reg_req_i.slot);
    end
  end

  assign pop = init_done_q && queue_valid && !head_hazard;

  // The ready is formed a cycle ahead. A request is held until it is accepted, so its slot is
  // known, and an empty queue with no dump arriving cannot pop in the accepting cycle.
  assign reg_accept = reg_req_i.valid && reg_ready_q;
  assign reg_ready_d = init_done_q && reg_req_i.valid && !reg_accept && !queue_valid &&
                       !cap_valid_q && !cap_valid_d && !reg_hazard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_ready_q <= 1'b0;
    end else begin
      reg_ready_q <= reg_ready_d;
    end
  end

  assign reg_req_ready_o = reg_ready_q;

  always_comb begin
    issue_o = '0;
    if (pop) begin
      issue_o.valid = 1'b1;
      issue_o.entry = head;
    end else if (reg_accept) begin
      issue_o.valid = 1'b1;
      issue_o.is_reg = 1'b1;
      issue_o.reg_error = reg_req_i.write || (reg_req_i.word >= 4'(REG_WORDS)) ||
                          (reg_req_i.slot >= SLOT_W'(NUM_SLOT));
      issue_o.reg_word = reg_req_i.word[1:0];
      issue_o.entry.slot = (reg_req_i.slot < SLOT_W'(NUM_SLOT)) ? reg_req_i.slot : '0;
    end
  end

  // READ ADDRESS
  // The RAM addresses are taken from the queue head whenever the queue holds an entry, and from
  // the register request otherwise, without waiting for the hazard. A request is only accepted on
  // an empty queue (a_read_alone), and every RAM ignores its address while issue_o.valid is low.
  always_comb begin
    if (queue_valid) begin
      read_slot_o = head.slot;
      read_word_o = head.hist_word;
    end else begin
      read_slot_o = (reg_req_i.slot < SLOT_W'(NUM_SLOT)) ? reg_req_i.slot : '0;
      read_word_o = '0;
    end
  end

  // ASSERTIONS
  `LMK_ASSERT(a_queue_room, !(cap_valid_q && queue_full), clk_i, rst_ni)
  `LMK_ASSERT(a_no_dump_in_init, !(pop && !init_done_q), clk_i, rst_ni)
  `LMK_ASSERT(a_read_alone, !(reg_accept && (pop || queue_valid || cap_valid_q)), clk_i, rst_ni)
  `LMK_ASSERT(a_read_after_slot, !(reg_accept && reg_slot_busy), clk_i, rst_ni)
  `LMK_ASSERT(a_read_address, !issue_o.valid || (read_slot_o == issue_o.entry.slot &&
              read_word_o == issue_o.entry.hist_word), clk_i, rst_ni)

endmodule
