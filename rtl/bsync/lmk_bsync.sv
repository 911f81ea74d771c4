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

  typedef logic [LANES*LANE_W-1:0] state_bits_t;

  // INTAKE
  token_t t1_q;
  token_t t2_q;
  token_t t3_q;
  token_t t4_q;
  // verilator lint_off UNUSEDSIGNAL
  token_t t5_q;
  // verilator lint_on UNUSEDSIGNAL
  token_t issue;
  logic [SLOT_W-1:0] read_slot;  // RAM read address of the issue
  logic [2:0] read_word;
  logic init_done;
  logic [ADDR_W-1:0] init_addr;
  logic [PIPE_STEPS-1:0] flight_valid;
  logic [PIPE_STEPS-1:0][SLOT_W-1:0] flight_slot;

  assign flight_valid = {t5_q.valid, t4_q.valid, t3_q.valid, t2_q.valid, t1_q.valid};
  assign flight_slot = {
    t5_q.entry.slot, t4_q.entry.slot, t3_q.entry.slot, t2_q.entry.slot, t1_q.entry.slot
  };

  lmk_bsync_intake u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dump_i         (dump_i),
      .dump_take_i    (dump_take_i),
      .reg_req_i      (reg_req_i),
      .reg_req_ready_o(reg_req_ready_o),
      .flight_valid_i (flight_valid),
      .flight_slot_i  (flight_slot),
      .issue_o        (issue),
      .read_slot_o    (read_slot),
      .read_word_o    (read_word),
      .init_done_o    (init_done),
      .init_addr_o    (init_addr)
  );

  assign init_done_o = init_done;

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
      .raddr_i(read_slot[ADDR_W-1:0]),
      .rdata_o(state_rdata)
  );

  assign hist_raddr = hist_addr(read_slot, read_word);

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
        .raddr_i(read_slot[ADDR_W-1:0]),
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
  logic at_start_q;  // the dump starts at a bit edge
  logic second_half_q;  // it starts in the second half of the bit
  band_e band0;
  logic written0;  // the dump's histogram word was written since the restart
  logic [BIN_W-1:0] count_read;
  logic [BIN_W-1:0] count_next;
  logic [BIN_W-1:0] count_other;
  logic [BIN_W:0] count_step;  // the bin plus one, carry on top
  logic [BIN_W:0] pair_step;
  logic [BIN_W:0] count_diff;  // carry set when the bin is at least its partner
  logic [BIN_W-1:0] pair_sum;
  logic count_above;
  logic [BIN_W-1:0] other_q;  // the bin 10 positions away
  state_t ram_state_q;
  logic [HIST_WORD_W-1:0] hist_q;
  logic [BATCH_RAMS-1:0][BATCH_WORD_W-1:0] batch_q;
  commit_state_e read_commit;
  commit_state_e read_commit_q;
  logic match_q;  // valid state of the same generation
  logic restart_q;  // first dump after a start
  logic [EPOCH_W-1:0] start_epoch_q;  // epoch where the dump's integration began
  logic second_half0;
  logic keep_sign0;  // the engine already wiped the meander
  logic negate0;
  logic [SUM_W-1:0] tail0;
  logic [SUM_W-1:0] neg_tail0;
  logic signed [SUM_W-1:0] piece_q;  // prompt with the meander removed
  logic signed [SUM_W-1:0] tail_q;  // prompt after the partial, meander removed

  assign read_state = state_t'(state_rdata[STATE_W-1:0]);
  assign restart0 = t1_q.valid && !t1_q.is_reg && !t1_q.entry.status && t1_q.entry.first;

  // Position of the dump in the bit grid, both for a plain and a wrapped epoch count
  assign end_pos0 = sub20(t1_q.entry.residue, read_state.edge_residue);
  assign end_wrap0 = sub20(t1_q.entry.residue_wrap, read_state.edge_residue);
  assign start_pos0 = sub20(t1_q.entry.start_residue, read_state.edge_residue);
  assign start_wrap0 = sub20(t1_q.entry.start_wrap, read_state.edge_residue);
  assign wrap0 = !restart0 && (read_state.stage == STAGE_SYNC) &&
                 (t1_q.entry.epoch < read_state.last_epoch);
  assign second_half0 = wrap0 ? (start_wrap0 >= MS_W'(HALF_BIT)) : (start_pos0 >= MS_W'(HALF_BIT));

  // The bin update is formed here, so step 1 starts from the new counts.
  assign band0 = restart0 ? t1_q.entry.band : read_state.band;

  // Histogram words not written since the restart read as zero. The counts are formed from the
  // word as read and the mask picks them last, because the mask comes from the slower state
  // macro. The pair sum adds the increment as a carry, beside the increment itself: a saturated
  // bin saturates the pair as well.
  always_comb begin
    written0 = 1'b0;
    // Check the index before the read so that synthesis sees it bounded
    if (32'(t1_q.entry.hist_word) < HIST_WORDS) begin
      written0 = !restart0 && read_state.hist_mask[t1_q.entry.hist_word];
    end
  end

  assign hist_word0 = written0 ? hist_rdata : '0;
  assign count_read = hist_rdata[BIN_W*t1_q.entry.lane+:BIN_W];
  assign count_other = hist_rdata[BIN_W*32'(t1_q.entry.lane^2'd2)+:BIN_W];
  assign count_step = bin_select(count_read, '0, 1'b1);
  assign count_next = count_step[BIN_W] ? BIN_MAX : count_step[BIN_W-1:0];
  assign pair_step = bin_select(count_read, count_other, 1'b1);
  assign pair_sum = pair_step[BIN_W] ? BIN_MAX : pair_step[BIN_W-1:0];
  assign count_diff = bin_select(count_read, ~count_other, 1'b1);
  assign count_above = count_diff[BIN_W] && !(count_read == BIN_MAX && count_other == BIN_MAX);

  // Meander removal of the pieces. The sign is chosen here, so step 1 adds registered operands
  // with no select in front of its adders.
  assign keep_sign0 = !restart0 && read_state.last_wipe;
  assign negate0 = (band0 == BAND_GLO) && second_half0 && !keep_sign0;
  assign tail0 = sum_select(t1_q.entry.prompt, ~t1_q.entry.prompt_partial, 1'b1);
  assign neg_tail0 = sum_select(t1_q.entry.prompt_partial, ~t1_q.entry.prompt, 1'b1);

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
    count_q <= written0 ? count_next : BIN_W'(1);
    other_q <= written0 ? count_other : '0;
    if (band0 == BAND_GLO) begin
      value_q <= written0 ? pair_sum : BIN_W'(1);
    end else begin
      value_q <= written0 ? count_next : BIN_W'(1);
    end
    above_q <= written0 ? count_above : 1'b1;
    wrap_q <= wrap0;
    end_pos_q <= wrap0 ? end_wrap0 : end_pos0;
    start_pos_q <= wrap0 ? start_wrap0 : start_pos0;
    at_start_q <= wrap0 ? (t1_q.entry.start_wrap == read_state.edge_residue) :
                          (t1_q.entry.start_residue == read_state.edge_residue);
    second_half_q <= second_half0;
    batch_q <= batch_rdata;
    read_commit_q <= read_commit;
    match_q <= (read_state.stage != STAGE_NONE) && (read_state.generation == t1_q.entry.generation);
    restart_q <= restart0;
    start_epoch_q <= sum_select(t1_q.entry.epoch, ~EPOCH_W'(t1_q.entry.int_len), 1'b1);
    piece_q <= negate0 ? sum_select(~t1_q.entry.prompt, '0, 1'b1) : t1_q.entry.prompt;
    tail_q <= keep_sign0 ? tail0 : neg_tail0;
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
  logic                     declared1;  // the edge lies at the start of the declaring dump
  bit_t                     bit1;
  logic   [           31:0] reg_data1;

  assign match = match_q;
  assign restart = restart_q;
  assign use1 = t2_q.valid && !t2_q.is_reg && !t2_q.entry.status && (t2_q.entry.first || match);
  assign flush1 = t2_q.valid && !t2_q.is_reg && t2_q.entry.status && match;

  assign base = ram_state_q;
  assign contiguous = base.last_valid && (start_epoch_q == base.last_epoch);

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
      .synced_o    (synced1),
      .edge_here_o (declared1)
  );

  lmk_bsync_piece u_piece (
      .entry_i      (t2_q.entry),
      .state_i      (base),
      .use_i        (use1),
      .declared_i   (declared1),
      .contiguous_i (contiguous),
      .end_pos_i    (end_pos_q),
      .start_pos_i  (start_pos_q),
      .at_start_i   (at_start_q),
      .second_half_i(second_half_q),
      .piece_i      (piece_q),
      .tail_i       (tail_q),
      .state_o      (cut),
      .bit_o        (bit1)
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

  assign state_we = !init_done || s4_write_q;
  assign state_waddr = !init_done ? init_addr : t5_q.entry.slot[ADDR_W-1:0];
  assign state_wdata = !init_done ? '0 : state_bits_t'(s4_state_q);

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
      .valid_o(rec_valid_o)
  );

  // The head register drives the port, so every field is a wire or a constant.
  always_comb begin
    rec_o = '0;
    rec_o.kind = REC_SYMBOLS;
    rec_o.slot = 8'(rec_head.slot);
    rec_o.flags[DUMP_F_GEN_LO+:GEN_W] = rec_head.generation;
    rec_o.flags[DUMP_F_BAND] = rec_head.band;
    rec_o.sample_time = rec_head.sample_time;
    rec_o.aux = 16'(rec_head.count);
    rec_o.payload[31:0] = rec_head.epoch;
    rec_o.payload[63:32] = {
      11'd0,
      rec_head.mark_index,
      5'd0,
      rec_head.inverted,
      rec_head.mark,
      rec_head.band,
      rec_head.symbol_ms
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
  `LMK_ASSERT(a_record_room, !(s4_rec_valid_q && rec_full), clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_rec_hold, rec_valid_o, rec_ready_i, rec_o, clk_i, rst_ni)
  `LMK_ASSERT(a_slot_range, !(t2_q.valid && !t2_q.is_reg) || t2_q.entry.slot < SLOT_W'(NUM_SLOT),
              clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_rec_known, rec_valid_o, clk_i, rst_ni)

endmodule
