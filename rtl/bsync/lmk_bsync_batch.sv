// Forms the soft values of a bit, appends them to the slot's batch and forms its record.
module lmk_bsync_batch
  import lmk_pkg::*;
  import lmk_bsync_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input entry_t entry_i,  // only the slot is needed
    // verilator lint_on UNUSEDSIGNAL
    input state_t state_i,
    input logic done_i,  // a good bit ended
    input logic broken_i,
    input logic flush_i,  // STATUS dump of the slot
    input logic signed [SUM_W-1:0] sum_first_i,  // GLONASS first half
    input logic signed [SUM_W-1:0] sum_i,  // GPS bit or GLONASS second half
    input logic [EXP_W-1:0] scale_i,
    input logic mark_i,
    input logic [BATCH_RAMS-1:0][BATCH_WORD_W-1:0] batch_i,  // stored words of the open batch
    output state_t state_o,
    output logic batch_we_o,
    output logic [1:0] batch_index_o,
    output logic [BATCH_WORD_W-1:0] batch_o,
    output logic rec_valid_o,
    output record_t rec_o
);

  logic                                        glo;
  logic   [      SOFT_W-1:0]                   soft_first;
  logic   [      SOFT_W-1:0]                   soft_last;
  logic   [     COUNT_W-1:0]                   count;
  logic   [     COUNT_W-1:0]                   added;
  logic   [             2:0]                   byte_pos;
  logic   [BATCH_WORD_W-1:0]                   word;
  logic                                        emit;
  // verilator lint_off UNUSEDSIGNAL
  state_t                                      batch;  // state whose batch is sent
  // verilator lint_on UNUSEDSIGNAL
  logic   [     COUNT_W-1:0]                   sent;
  logic   [     COUNT_W-1:0]                   full_words;
  logic   [ BATCH_WORDS-1:0][BATCH_WORD_W-1:0] symbols;

  assign glo = state_i.band == BAND_GLO;

  // SOFT VALUES
  assign soft_first = soft_value(sum_first_i, scale_i);
  assign soft_last = soft_value(sum_i, scale_i);

  // APPEND
  assign added = glo ? COUNT_W'(2) : COUNT_W'(1);
  assign count = state_i.count + added;
  assign byte_pos = state_i.count[2:0];

  always_comb begin
    word = state_i.word;
    word[SOFT_W*byte_pos+:SOFT_W] = glo ? soft_first : soft_last;
    if (glo) begin
      word[SOFT_W*(32'(byte_pos)+1)+:SOFT_W] = soft_last;
    end
  end

  // NEXT STATE
  always_comb begin
    state_o = state_i;
    batch = state_i;
    emit = 1'b0;
    batch_we_o = 1'b0;
    batch_index_o = '0;
    batch_o = word;
    if (broken_i || flush_i) begin
      emit = state_i.count != '0;
      state_o.count = '0;
      state_o.word = '0;
      state_o.batch_mark = 1'b0;
    end else if (done_i) begin
      if (mark_i) begin
        state_o.batch_mark = 1'b1;
        state_o.batch_inverted = state_i.mark_inverted;
        state_o.batch_mark_index = 5'(count - 1'b1);
      end
      state_o.count = count;
      state_o.word = word;
      batch = state_o;
      if (count == COUNT_W'(BATCH_MAX)) begin
        emit = 1'b1;
        state_o.count = '0;
        state_o.word = '0;
        state_o.batch_mark = 1'b0;
      end else if (count[2:0] == 3'd0) begin
        batch_we_o = 1'b1;
        batch_index_o = 2'(count[COUNT_W-1:3] - 1'b1);
        state_o.word = '0;
      end
    end
  end

  // RECORD
  assign sent = batch.count;
  assign full_words = sent >> 3;

  always_comb begin
    for (int j = 0; j < BATCH_RAMS; j++) begin
      if (COUNT_W'(j) < full_words) begin
        symbols[j] = batch_i[j];
      end else if (COUNT_W'(j) == full_words) begin
        symbols[j] = batch.word;
      end else begin
        symbols[j] = '0;
      end
    end
    symbols[BATCH_WORDS-1] = (full_words >= COUNT_W'(BATCH_RAMS)) ? batch.word : '0;
  end

  always_comb begin
    rec_o.symbols = symbols;
    rec_o.sample_time = batch.batch_time;
    rec_o.epoch = batch.batch_epoch;
    rec_o.count = sent;
    rec_o.mark = batch.batch_mark;
    rec_o.inverted = batch.batch_inverted;
    rec_o.mark_index = batch.batch_mark_index;
    rec_o.band = state_i.band;
    rec_o.symbol_ms = glo ? 8'(GLO_SYMBOL_MS) : 8'(GPS_SYMBOL_MS);
    rec_o.generation = state_i.generation;
    rec_o.slot = entry_i.slot;
  end

  assign rec_valid_o = emit;

endmodule
