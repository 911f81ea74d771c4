// Bit synchronization, time-mark search and symbol records of every tracking slot.
module lmk_bsync
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_bsync_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // Only the prompt of the totals and partials is used
    // verilator lint_off UNUSEDSIGNAL
    input  dump_t        dump_i,           // dump bus
    // verilator lint_on UNUSEDSIGNAL
    input  logic         dump_take_i,      // dump_i is transferred in this cycle
    input  bsync_cfg_t   cfg_i,
    output mode_commit_t commit_o,
    input  logic         commit_ready_i,
    input  commit_rsp_t  commit_rsp_i,
    output rec_t         rec_o,            // symbol records
    output logic         rec_valid_o,
    input  logic         rec_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    input  unit_req_t    reg_req_i,        // the words are read-only
    // verilator lint_on UNUSEDSIGNAL
    output logic         reg_req_ready_o,
    output unit_rsp_t    reg_rsp_o,
    output logic         init_done_o,      // per-slot RAM cleared after reset
    output logic         sync_o            // one-cycle pulse, interrupt bit SYNC
);

  `include "lmk_assert.svh"

  localparam int unsigned ADDR_W = $clog2(NUM_SLOT);

  typedef struct packed {
    logic       valid;
    logic       is_reg;
    logic       reg_error;
    logic [1:0] reg_word;
    entry_t     entry;
  } token_t;

  typedef logic [LANES*LANE_W-1:0] state_bits_t;

  // CAPTURE
  entry_t cap_d;
  entry_t cap_q;
  logic cap_valid_d;
  logic cap_valid_q;
  logic [DIGIT_W-1:0] cap_digits_q;  // epoch digit sum, for the epoch modulo 20
  entry_t push_entry;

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

  always_comb begin
    push_entry = cap_q;
    push_entry.residue = mod20_finish(cap_digits_q, cap_q.epoch[1:0]);
    // 2^32 is 0 mod 4 and 1 mod 5
    push_entry.residue_wrap = mod20_finish(cap_digits_q + 1'b1, cap_q.epoch[1:0]);
    push_entry.start_epoch = cap_q.epoch - EPOCH_W'(cap_q.int_len);
    push_entry.position = sub20(cap_q.ms_in_bit, MS_W'(1));
    {push_entry.lane, push_entry.hist_word} = bin_place(push_entry.position);
  end

  // DUMP QUEUE
  entry_t head;
  logic   queue_full;
  logic   queue_empty;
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
      .empty_o(queue_empty)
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

  // ISSUE
  // A dump or register read enters when no earlier token of its slot is in flight.
  token_t t1_q;
  token_t t2_q;
  token_t t3_q;
  token_t t4_q;
  // verilator lint_off UNUSEDSIGNAL
  token_t t5_q;
  // verilator lint_on UNUSEDSIGNAL
  logic   head_hazard;
  logic   reg_hazard;
  logic   reg_accept;
  token_t issue;

  function automatic logic in_flight(input logic valid, input logic [SLOT_W-1:0] token_slot,
                                     input logic [SLOT_W-1:0] slot);
    return valid && (token_slot == slot);
  endfunction

  assign head_hazard = in_flight(
      t1_q.valid, t1_q.entry.slot, head.slot
  ) || in_flight(
      t2_q.valid, t2_q.entry.slot, head.slot
  ) || in_flight(
      t3_q.valid, t3_q.entry.slot, head.slot
  ) || in_flight(
      t4_q.valid, t4_q.entry.slot, head.slot
  ) || in_flight(
      t5_q.valid, t5_q.entry.slot, head.slot
  );
  assign reg_hazard = in_flight(
      t1_q.valid, t1_q.entry.slot, reg_req_i.slot
  ) || in_flight(
      t2_q.valid, t2_q.entry.slot, reg_req_i.slot
  ) || in_flight(
      t3_q.valid, t3_q.entry.slot, reg_req_i.slot
  ) || in_flight(
      t4_q.valid, t4_q.entry.slot, reg_req_i.slot
  ) || in_flight(
      t5_q.valid, t5_q.entry.slot, reg_req_i.slot
  );

  // A register read waits for an empty queue, so it sees every dump taken before it.
  assign pop = init_done_q && !queue_empty && !head_hazard;
  assign reg_accept = init_done_q && reg_req_i.valid && queue_empty && !cap_valid_q && !reg_hazard;
  assign reg_req_ready_o = reg_accept;

  always_comb begin
    issue = '0;
    if (pop) begin
      issue.valid = 1'b1;
      issue.entry = head;
    end else if (reg_accept) begin
      issue.valid = 1'b1;
      issue.is_reg = 1'b1;
      issue.reg_error = reg_req_i.write || (reg_req_i.word >= 4'(REG_WORDS)) ||
                        (reg_req_i.slot >= SLOT_W'(NUM_SLOT));
      issue.reg_word = reg_req_i.word[1:0];
      issue.entry.slot = (reg_req_i.slot < SLOT_W'(NUM_SLOT)) ? reg_req_i.slot : '0;
    end
  end

  // PIPELINE TOKENS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_q <= '0;
      t2_q <= '0;
      t3_q <= '0;
      t4_q <= '0;
      t5_q <= '0;
    end else begin
      t1_q <= issue;
      t2_q <= t1_q;
      t3_q <= t2_q;
      t4_q <= t3_q;
      t5_q <= t4_q;
    end
  end

  // MEMORIES
  logic                                             state_we;
  logic        [      ADDR_W-1:0]                   state_waddr;
  state_bits_t                                      state_wdata;
  // verilator lint_off UNUSEDSIGNAL
  state_bits_t                                      state_rdata;  // the top lane is padded
  // verilator lint_on UNUSEDSIGNAL
  logic        [ HIST_ADDR_W-1:0]                   hist_raddr;
  logic                                             hist_we;
  logic        [ HIST_ADDR_W-1:0]                   hist_waddr;
  logic        [ HIST_WORD_W-1:0]                   hist_wdata;
  logic        [ HIST_WORD_W-1:0]                   hist_rdata;
  logic        [  BATCH_RAMS-1:0]                   batch_we;
  logic        [BATCH_WORD_W-1:0]                   batch_wdata;
  logic        [  BATCH_RAMS-1:0][BATCH_WORD_W-1:0] batch_rdata;

  function automatic logic [HIST_ADDR_W-1:0] hist_addr(input logic [SLOT_W-1:0] slot,
                                                       input logic [2:0] word);
    return HIST_ADDR_W'(slot) * HIST_ADDR_W'(HIST_WORDS) + HIST_ADDR_W'(word);
  endfunction

  lmk_ram_tp #(
      .DEPTH(NUM_SLOT),
      .WIDTH(LANES * LANE_W)
  ) u_state (
      .clk_i  (clk_i),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (issue.valid),
      .raddr_i(issue.entry.slot[ADDR_W-1:0]),
      .rdata_o(state_rdata)
  );

  assign hist_raddr = hist_addr(issue.entry.slot, issue.entry.hist_word);

  lmk_ram_tp #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(HIST_WORD_W)
  ) u_hist (
      .clk_i  (clk_i),
      .we_i   (hist_we),
      .waddr_i(hist_waddr),
      .wdata_i(hist_wdata),
      .re_i   (issue.valid),
      .raddr_i(hist_raddr),
      .rdata_o(hist_rdata)
  );

  for (genvar w = 0; w < BATCH_RAMS; w++) begin : g_batch
    lmk_ram_tp #(
        .DEPTH(NUM_SLOT),
        .WIDTH(BATCH_WORD_W)
    ) u_batch (
        .clk_i  (clk_i),
        .we_i   (batch_we[w]),
        .waddr_i(t5_q.entry.slot[ADDR_W-1:0]),
        .wdata_i(batch_wdata),
        .re_i   (issue.valid),
        .raddr_i(issue.entry.slot[ADDR_W-1:0]),
        .rdata_o(batch_rdata[w])
    );
  end

  // READ REGISTERS
  // The macro outputs are registered before any logic, to keep their access time off the
  // search path.
  state_t read_state;
  state_t fresh;
  logic restart0;
  logic [HIST_WORD_W-1:0] hist_word0;
  logic [BIN_W-1:0] count_q;  // the dump's bin after the increment
  logic [BIN_W-1:0] value_q;  // that bin, or with its partner for GLONASS
  logic above_q;  // the bin is above its partner
  logic [MS_W-1:0] end_pos0;
  logic [MS_W-1:0] end_wrap0;
  logic [MS_W-1:0] start_pos0;
  logic [MS_W-1:0] start_wrap0;
  logic wrap0;
  logic wrap_q;  // the epoch count wrapped since the slot's last used dump
  logic [MS_W-1:0] end_pos_q;
  logic [MS_W-1:0] start_pos_q;
  band_e band0;
  logic [BIN_W-1:0] count_read;
  logic [BIN_W-1:0] count_next;
  logic [BIN_W-1:0] count_other;
  logic [BIN_W:0] pair_wide;
  logic [BIN_W-1:0] pair_sum;
  logic [BIN_W-1:0] other_q;  // the bin 10 positions away
  state_t ram_state_q;
  logic [HIST_WORD_W-1:0] hist_q;
  logic [BATCH_RAMS-1:0][BATCH_WORD_W-1:0] batch_q;
  commit_state_e read_commit;
  commit_state_e read_commit_q;
  logic match_q;  // valid state of the same generation
  logic restart_q;  // first dump after a start

  assign read_state = state_t'(state_rdata[STATE_W-1:0]);
  assign restart0 = t1_q.valid && !t1_q.is_reg && !t1_q.entry.status && t1_q.entry.first;

  // Position of the dump in the bit grid, both for a plain and a wrapped epoch count
  assign end_pos0 = sub20(t1_q.entry.residue, read_state.edge_residue);
  assign end_wrap0 = sub20(t1_q.entry.residue_wrap, read_state.edge_residue);
  assign start_pos0 = (t1_q.entry.int_len == LEN_W'(MS_IN_BIT)) ? end_pos0 : sub20(
      end_pos0, MS_W'(t1_q.entry.int_len)
  );
  assign start_wrap0 = (t1_q.entry.int_len == LEN_W'(MS_IN_BIT)) ? end_wrap0 : sub20(
      end_wrap0, MS_W'(t1_q.entry.int_len)
  );
  assign wrap0 = !restart0 && (read_state.stage == STAGE_SYNC) &&
                 (t1_q.entry.epoch < read_state.last_epoch);

  // The bin update is formed here, so step 1 starts from the new counts.
  assign band0 = restart0 ? t1_q.entry.band : read_state.band;
  assign count_read = hist_word0[BIN_W*t1_q.entry.lane+:BIN_W];
  assign count_next = (count_read == BIN_MAX) ? BIN_MAX : count_read + 1'b1;
  assign count_other = hist_word0[BIN_W*32'(t1_q.entry.lane^2'd2)+:BIN_W];
  assign pair_wide = {1'b0, count_next} + {1'b0, count_other};
  assign pair_sum = pair_wide[BIN_W] ? BIN_MAX : pair_wide[BIN_W-1:0];

  // Histogram words not written since the restart read as zero.
  always_comb begin
    hist_word0 = '0;
    // Check the index before the read so that synthesis sees it bounded
    if (32'(t1_q.entry.hist_word) < HIST_WORDS) begin
      if (!restart0 && read_state.hist_mask[t1_q.entry.hist_word]) begin
        hist_word0 = hist_rdata;
      end
    end
  end

  // A restart replaces the state as read, so step 1 sees the fresh state without a mux.
  always_comb begin
    fresh = '0;
    fresh.stage = STAGE_SEARCH;
    fresh.band = t1_q.entry.band;
    fresh.generation = t1_q.entry.generation;
  end

  always_ff @(posedge clk_i) begin
    ram_state_q <= restart0 ? fresh : read_state;
    hist_q <= hist_word0;
    count_q <= count_next;
    other_q <= count_other;
    value_q <= (band0 == BAND_GLO) ? pair_sum : count_next;
    above_q <= count_next > count_other;
    wrap_q <= wrap0;
    end_pos_q <= wrap0 ? end_wrap0 : end_pos0;
    start_pos_q <= wrap0 ? start_wrap0 : start_pos0;
    batch_q <= batch_rdata;
    read_commit_q <= read_commit;
    match_q <= (read_state.stage != STAGE_NONE) && (read_state.generation == t1_q.entry.generation);
    restart_q <= restart0;
  end

  // STEP 1: USE, SEARCH AND PIECES
  state_t                   base;
  state_t                   searched;
  // verilator lint_off UNUSEDSIGNAL
  state_t                   cut;
  // verilator lint_on UNUSEDSIGNAL
  state_t                   step1;
  logic                     restart;
  logic                     match;
  logic                     use1;
  logic                     flush1;
  logic                     contiguous;
  logic                     hist_we1;
  logic   [HIST_WORD_W-1:0] hist_word1;
  logic                     synced1;
  bit_t                     bit1;
  logic   [           31:0] reg_data1;

  assign match = match_q;
  assign restart = restart_q;
  assign use1 = t2_q.valid && !t2_q.is_reg && !t2_q.entry.status && (t2_q.entry.first || match);
  assign flush1 = t2_q.valid && !t2_q.is_reg && t2_q.entry.status && match;

  assign base = ram_state_q;
  assign contiguous = base.last_valid && (t2_q.entry.start_epoch == base.last_epoch);

  lmk_bsync_search u_search (
      .entry_i     (t2_q.entry),
      .state_i     (base),
      .use_i       (use1),
      .contiguous_i(contiguous),
      .hist_i      (hist_q),
      .count_i     (count_q),
      .other_i     (other_q),
      .value_i     (value_q),
      .above_i     (above_q),
      .cfg_i       (cfg_i),
      .state_o     (searched),
      .hist_we_o   (hist_we1),
      .hist_o      (hist_word1),
      .synced_o    (synced1)
  );

  lmk_bsync_piece u_piece (
      .entry_i     (t2_q.entry),
      .state_i     (base),
      .use_i       (use1),
      .contiguous_i(contiguous),
      .end_pos_i   (end_pos_q),
      .start_pos_i (start_pos_q),
      .state_o     (cut),
      .bit_o       (bit1)
  );

  always_comb begin
    step1 = searched;
    if (use1 && wrap_q) begin
      step1.edge_residue = add20(base.edge_residue, MS_W'(WRAP_STEP));
    end
    step1.good = cut.good;
    step1.sum_first = cut.sum_first;
    step1.sum_last = cut.sum_last;
    step1.batch_epoch = cut.batch_epoch;
    step1.batch_time = cut.batch_time;
    if (use1) begin
      step1.last_valid = 1'b1;
      step1.last_epoch = t2_q.entry.epoch;
      step1.last_time  = t2_q.entry.sample_time;
      step1.last_wipe  = t2_q.entry.wipe;
    end
  end

  // Slot window words, answered from the state as read
  always_comb begin
    case (t2_q.reg_word)
      2'd0: begin
        reg_data1 = '0;
        reg_data1[1:0] = ram_state_q.stage;
        reg_data1[6:4] = read_commit_q;
        reg_data1[8] = ram_state_q.band;
        reg_data1[15:12] = ram_state_q.generation;
        reg_data1[20:16] = ram_state_q.edge_pos;
        reg_data1[27:24] = ram_state_q.meander;
      end
      2'd1: reg_data1 = {ram_state_q.second, ram_state_q.best};
      2'd2: reg_data1 = ram_state_q.mark_epoch;
      default:
      reg_data1 = {
        3'd0, ram_state_q.mark_errors, 7'd0, ram_state_q.mark_inverted, ram_state_q.mark_count
      };
    endcase
  end

  // STEP 2: SOFT VALUES AND TIME MARK
  state_t                                     s2_state_q;
  bit_t                                       s2_bit_q;
  logic                                       s2_use_q;
  logic                                       s2_restart_q;
  logic                                       s2_flush_q;
  logic                                       s2_synced_q;
  logic                                       s2_hist_we_q;
  logic   [HIST_WORD_W-1:0]                   s2_hist_q;
  logic   [ BATCH_RAMS-1:0][BATCH_WORD_W-1:0] s2_batch_q;
  logic   [           31:0]                   s2_reg_data_q;
  state_t                                     step2;
  logic   [      EXP_W-1:0]                   scale2;
  logic                                       mark2;

  always_ff @(posedge clk_i) begin
    s2_state_q <= step1;
    s2_bit_q <= bit1;
    s2_use_q <= use1;
    s2_restart_q <= restart;
    s2_flush_q <= flush1;
    s2_synced_q <= synced1;
    s2_hist_we_q <= hist_we1;
    s2_hist_q <= hist_word1;
    s2_batch_q <= batch_q;
    s2_reg_data_q <= reg_data1;
  end

  lmk_bsync_soft u_soft (
      .entry_i      (t3_q.entry),
      .state_i      (s2_state_q),
      .bit_i        (s2_bit_q),
      .mark_errors_i(cfg_i.mark_errors),
      .state_o      (step2),
      .scale_o      (scale2),
      .mark_o       (mark2)
  );

  // STEP 3: SOFT VALUES, BATCH, RECORD AND COMMIT FIELDS
  state_t                                           s3_state_q;
  logic                                             s3_done_q;
  logic                                             s3_broken_q;
  logic                                             s3_use_q;
  logic                                             s3_restart_q;
  logic                                             s3_flush_q;
  logic                                             s3_synced_q;
  logic                                             s3_mark_q;
  logic signed [       SUM_W-1:0]                   s3_sum_first_q;
  logic signed [       SUM_W-1:0]                   s3_sum_q;
  logic        [       EXP_W-1:0]                   s3_scale_q;
  logic                                             s3_hist_we_q;
  logic        [ HIST_WORD_W-1:0]                   s3_hist_q;
  logic        [  BATCH_RAMS-1:0][BATCH_WORD_W-1:0] s3_batch_q;
  logic        [            31:0]                   s3_reg_data_q;
  state_t                                           step3;
  logic                                             batch_we3;
  logic        [             1:0]                   batch_index3;
  logic        [BATCH_WORD_W-1:0]                   batch_word3;
  logic                                             rec_valid3;
  record_t                                          rec3;
  logic        [        MS_W-1:0]                   lead_ahead;
  logic        [          MS_W:0]                   lead_epochs;
  logic        [       LEN_W-1:0]                   track_len;
  ctx_mode_t                                        mode3;

  always_ff @(posedge clk_i) begin
    s3_state_q <= step2;
    s3_done_q <= s2_bit_q.done;
    s3_broken_q <= s2_bit_q.broken;
    s3_use_q <= s2_use_q;
    s3_restart_q <= s2_restart_q;
    s3_flush_q <= s2_flush_q;
    s3_synced_q <= s2_synced_q;
    s3_mark_q <= mark2;
    s3_sum_first_q <= (s2_state_q.band == BAND_GLO) ? s2_bit_q.sum_first : s2_bit_q.sum_last;
    s3_sum_q <= s2_bit_q.sum_last;
    s3_scale_q <= scale2;
    s3_hist_we_q <= s2_hist_we_q;
    s3_hist_q <= s2_hist_q;
    s3_batch_q <= s2_batch_q;
    s3_reg_data_q <= s2_reg_data_q;
  end

  lmk_bsync_batch u_batch (
      .entry_i      (t4_q.entry),
      .state_i      (s3_state_q),
      .done_i       (s3_done_q),
      .broken_i     (s3_broken_q),
      .flush_i      (s3_flush_q),
      .sum_first_i  (s3_sum_first_q),
      .sum_i        (s3_sum_q),
      .scale_i      (s3_scale_q),
      .mark_i       (s3_mark_q),
      .batch_i      (s3_batch_q),
      .state_o      (step3),
      .batch_we_o   (batch_we3),
      .batch_index_o(batch_index3),
      .batch_o      (batch_word3),
      .rec_valid_o  (rec_valid3),
      .rec_o        (rec3)
  );

  // Commit target: the first bit edge at least MIN_LEAD epochs after the dump
  assign lead_ahead = sub20(s3_state_q.edge_residue, t4_q.entry.residue);
  assign lead_epochs = (lead_ahead < MS_W'(MIN_LEAD)) ? {1'b0, lead_ahead} + (MS_W + 1)'(NUM_BIN)
                                                      : {1'b0, lead_ahead};
  assign track_len = (cfg_i.int_len == '0 || cfg_i.int_len > LEN_W'(INT_LEN_MAX)) ?
                     LEN_W'(INT_LEN_MAX) : cfg_i.int_len;

  always_comb begin
    mode3 = '0;
    mode3.target = t4_q.entry.epoch + EPOCH_W'(lead_epochs);
    mode3.align = 1'b1;
    mode3.ms_in_bit = '0;
    mode3.int_len = track_len;
    mode3.spacing = t4_q.entry.spacing;
    mode3.partial = (s3_state_q.band == BAND_GLO && track_len == LEN_W'(MS_IN_BIT)) ?
                    LEN_W'(GLO_PARTIAL) : '0;
    mode3.wipe = s3_state_q.band == BAND_GLO;
    mode3.profile = cfg_i.profile;
  end

  // STEP 4: WRITE-BACK
  state_t                       s4_state_q;
  logic                         s4_write_q;
  logic                         s4_use_q;
  logic                         s4_restart_q;
  logic                         s4_want_q;
  logic                         s4_event_q;
  logic                         s4_hist_we_q;
  logic      [ HIST_WORD_W-1:0] s4_hist_q;
  logic      [ HIST_ADDR_W-1:0] s4_hist_addr_q;
  logic                         s4_batch_we_q;
  logic      [             1:0] s4_batch_index_q;
  logic      [BATCH_WORD_W-1:0] s4_batch_q;
  logic                         s4_rec_valid_q;
  record_t                      s4_rec_q;
  ctx_mode_t                    s4_mode_q;
  logic      [            31:0] s4_reg_data_q;

  always_ff @(posedge clk_i) begin
    s4_state_q <= s3_flush_q ? '0 : step3;
    s4_hist_q <= s3_hist_q;
    s4_hist_addr_q <= hist_addr(t4_q.entry.slot, t4_q.entry.hist_word);
    s4_batch_index_q <= batch_index3;
    s4_batch_q <= batch_word3;
    s4_rec_q <= rec3;
    s4_mode_q <= mode3;
    s4_reg_data_q <= s3_reg_data_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_write_q <= 1'b0;
      s4_use_q <= 1'b0;
      s4_restart_q <= 1'b0;
      s4_want_q <= 1'b0;
      s4_event_q <= 1'b0;
      s4_hist_we_q <= 1'b0;
      s4_batch_we_q <= 1'b0;
      s4_rec_valid_q <= 1'b0;
    end else begin
      s4_write_q <= s3_use_q || s3_flush_q;
      s4_use_q <= s3_use_q;
      s4_restart_q <= s3_restart_q;
      s4_want_q <= s3_synced_q && cfg_i.auto_align && t4_q.entry.mode_hw;
      s4_event_q <= s3_synced_q || s3_mark_q;
      s4_hist_we_q <= s3_hist_we_q;
      s4_batch_we_q <= batch_we3;
      s4_rec_valid_q <= rec_valid3;
    end
  end

  assign state_we = !init_done_q || s4_write_q;
  assign state_waddr = !init_done_q ? init_addr_q : t5_q.entry.slot[ADDR_W-1:0];
  assign state_wdata = !init_done_q ? '0 : state_bits_t'(s4_state_q);

  assign hist_we = s4_hist_we_q;
  assign hist_waddr = s4_hist_addr_q;
  assign hist_wdata = s4_hist_q;

  for (genvar w = 0; w < BATCH_RAMS; w++) begin : g_batch_we
    assign batch_we[w] = s4_batch_we_q && (s4_batch_index_q == 2'(w));
  end
  assign batch_wdata = s4_batch_q;

  // MODE COMMITS
  lmk_bsync_commit u_commit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_slot_i   (t1_q.entry.slot[ADDR_W-1:0]),
      .read_state_o  (read_commit),
      .use_i         (s4_use_q),
      .restart_i     (s4_restart_q),
      .want_i        (s4_want_q),
      .slot_i        (t5_q.entry.slot),
      .generation_i  (t5_q.entry.generation),
      .mode_i        (s4_mode_q),
      .commit_o      (commit_o),
      .commit_ready_i(commit_ready_i),
      .commit_rsp_i  (commit_rsp_i)
  );

  // RECORDS
  record_t rec_head;
  logic    rec_full;
  logic    rec_empty;

  lmk_bsync_fifo #(
      .DEPTH (REC_QUEUE_DEPTH),
      .T     (record_t),
      .IN_RAM(1'b1)
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (s4_rec_valid_q),
      .data_i (s4_rec_q),
      .full_o (rec_full),
      .pop_i  (rec_valid_o && rec_ready_i),
      .data_o (rec_head),
      .empty_o(rec_empty)
  );

  assign rec_valid_o = !rec_empty;

  always_comb begin
    rec_o = '0;
    rec_o.kind = REC_SYMBOLS;
    rec_o.slot = 8'(rec_head.slot);
    rec_o.flags[DUMP_F_GEN_LO+:GEN_W] = rec_head.generation;
    rec_o.flags[DUMP_F_BAND] = rec_head.band == BAND_GLO;
    rec_o.sample_time = rec_head.sample_time;
    rec_o.aux = 16'(rec_head.count);
    rec_o.payload[31:0] = rec_head.epoch;
    rec_o.payload[63:32] = {
      11'd0,
      rec_head.mark_index,
      5'd0,
      rec_head.inverted,
      rec_head.mark,
      rec_head.band == BAND_GLO,
      (rec_head.band == BAND_GLO) ? 8'(GLO_SYMBOL_MS) : 8'(GPS_SYMBOL_MS)
    };
    rec_o.payload[64+:BATCH_WORDS*BATCH_WORD_W] = rec_head.symbols;
  end

  // EVENTS AND REGISTER RESPONSES
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 1'b0;
      reg_rsp_o <= '0;
    end else begin
      sync_q <= s4_event_q;
      reg_rsp_o.valid <= t5_q.valid && t5_q.is_reg;
      reg_rsp_o.error <= t5_q.valid && t5_q.is_reg && t5_q.reg_error;
      reg_rsp_o.rdata <= (t5_q.valid && t5_q.is_reg && !t5_q.reg_error) ? s4_reg_data_q : '0;
    end
  end

  assign sync_o = sync_q;

  // ASSERTIONS
  `LMK_ASSERT(a_queue_room, !(cap_valid_q && queue_full), clk_i, rst_ni)
  `LMK_ASSERT(a_record_room, !(s4_rec_valid_q && rec_full), clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_rec_hold, rec_valid_o, rec_ready_i, rec_o, clk_i, rst_ni)
  `LMK_ASSERT(a_no_dump_in_init, !(pop && !init_done_q), clk_i, rst_ni)
  `LMK_ASSERT(a_slot_range, !(t2_q.valid && !t2_q.is_reg) || t2_q.entry.slot < SLOT_W'(NUM_SLOT),
              clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_rec_known, rec_valid_o, clk_i, rst_ni)

endmodule
