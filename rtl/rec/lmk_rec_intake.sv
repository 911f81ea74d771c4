// Record intake: source rotation, error latch, numbering and FIFO writes.
module lmk_rec_intake
  import lmk_pkg::*;
  import lmk_rec_pkg::*;
#(
    parameter int unsigned FIFO_RECORDS = 128,
    parameter int unsigned ROW_W = 256,
    localparam int unsigned ROWS = 2 * FIFO_RECORDS,
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS),
    localparam int unsigned COUNT_W = $clog2(FIFO_RECORDS + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  dump_t                  dump_i,
    output logic                   dump_ready_o,
    input  rec_t                   tbase_rec_i,
    input  logic                   tbase_valid_i,
    output logic                   tbase_ready_o,
    input  rec_t                   sync_rec_i,
    input  logic                   sync_valid_i,
    output logic                   sync_ready_o,
    input  rec_t                   acq_rec_i,
    input  logic                   acq_valid_i,
    output logic                   acq_ready_o,
    input  logic  [    TIME_W-1:0] sample_count_i,
    input  logic  [           8:0] error_i,
    input  logic                   free_i,          // a record left the FIFO
    output logic                   commit_o,        // a record is complete in the FIFO
    output logic                   ram_we_o,
    output logic  [ROW_ADDR_W-1:0] ram_waddr_o,
    output logic  [     ROW_W-1:0] ram_wdata_o,
    output logic                   drop_o,
    output rec_type_e              drop_type_o,
    output logic  [          31:0] next_seq_o
);

  `include "lmk_assert.svh"

  localparam int unsigned NUM_SOURCE = 5;
  localparam int unsigned SOURCE_W = 3;
  localparam int unsigned SOURCE_DUMP = 0;
  localparam int unsigned SOURCE_TBASE = 1;
  localparam int unsigned SOURCE_SYNC = 2;
  localparam int unsigned SOURCE_ACQ = 3;
  localparam int unsigned SOURCE_ERROR = 4;
  localparam int unsigned NUM_CODE = 9;
  localparam int unsigned CODE_W = 4;
  localparam int unsigned TURN_CODES = 1 << CODE_W;  // codes past NUM_CODE never pend
  localparam int unsigned PENDING_W = 8;
  localparam int unsigned WORDS = REC_PAYLOAD_W / 32;
  localparam int unsigned IMAGE_W = 2 * ROW_W;

  typedef logic [WORDS-1:0][31:0] words_t;

  // Stored record: the source record with the sequence number between flags and sample time
  typedef struct packed {
    logic [REC_PAYLOAD_W-1:0] payload;
    logic [15:0]              aux;
    logic [REC_TIME_W-1:0]    sample_time;
    logic [31:0]              seq_number;
    logic [15:0]              flags;
    logic [7:0]               slot;
    rec_type_e                kind;
  } image_t;

  // ERROR LATCH
  logic [NUM_CODE-1:0][PENDING_W-1:0] pending_q;
  logic [  CODE_W-1:0]                code_turn_q;
  logic [  CODE_W-1:0]                code_pick;
  logic [TURN_CODES-1:0]              pending_any;
  logic                               error_any;
  logic                               take_error;

  always_comb begin
    pending_any = '0;
    for (int unsigned code = 0; code < NUM_CODE; code++) begin
      pending_any[code] = pending_q[code] != '0;
    end
  end

  // The rotation runs over all values of the code index, so that it wraps without a compare. The
  // request to the source rotation is a plain OR, off the path of the pick.
  assign error_any = |pending_any;

  always_comb begin
    logic [2*TURN_CODES-1:0] doubled;
    logic [  TURN_CODES-1:0] rotated;
    logic [      CODE_W-1:0] offset;
    doubled = {pending_any, pending_any};
    rotated = TURN_CODES'(doubled >> code_turn_q);
    offset = '0;
    for (int index = TURN_CODES - 1; index >= 0; index--) begin
      if (rotated[index]) begin
        offset = CODE_W'(index);
      end
    end
    code_pick = code_turn_q + offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      code_turn_q <= '0;
    end else begin
      for (int unsigned code = 0; code < NUM_CODE; code++) begin
        if (take_error && (code_pick == CODE_W'(code))) begin
          pending_q[code] <= PENDING_W'(error_i[code]);
        end else if (error_i[code] && (pending_q[code] != '1)) begin
          pending_q[code] <= pending_q[code] + 1'b1;
        end
      end
      if (take_error) begin
        code_turn_q <= code_pick + 1'b1;
      end
    end
  end

  // SOURCE ROTATION
  // The grant is registered. It is decided one cycle ahead among the sources that offer a record
  // and are not taken in this cycle, which still offer it in the next one because valid is held
  // until ready. A stored record blocks the write port for the cycle after it, so no grant is
  // decided for that cycle.
  logic [NUM_SOURCE-1:0] request;
  logic [NUM_SOURCE-1:0] candidate;
  logic [NUM_SOURCE-1:0] grant_q;
  logic [  SOURCE_W-1:0] source_turn_q;  // next of the other sources
  logic                  dump_turn_q;    // the dump bus goes first
  logic [  SOURCE_W-1:0] source_pick;
  logic                  source_any;
  logic                  decide;
  logic [  SOURCE_W-1:0] pick_q;         // source taken in this cycle
  logic                  accept;
  logic                  row0_q;         // row 0 of the stage is written this cycle
  logic                  row1_q;         // row 1 of the stage is written this cycle
  logic [   COUNT_W-1:0] count_q;
  logic                  full;
  logic                  store;

  assign request[SOURCE_DUMP]  = dump_i.valid;
  assign request[SOURCE_TBASE] = tbase_valid_i;
  assign request[SOURCE_SYNC]  = sync_valid_i;
  assign request[SOURCE_ACQ]   = acq_valid_i;
  assign request[SOURCE_ERROR] = error_any;
  assign candidate             = request & ~grant_q;

  // Dumps take every other record at least, so twelve dumps of a phase clear in 48 cycles and
  // no engine holds a dump into its next block. The other sources rotate among themselves.
  always_comb begin
    source_any  = 1'b0;
    source_pick = source_turn_q;
    if (dump_turn_q && candidate[SOURCE_DUMP]) begin
      source_any  = 1'b1;
      source_pick = SOURCE_W'(SOURCE_DUMP);
    end
    for (int unsigned offset = 0; offset < NUM_SOURCE - 1; offset++) begin
      int unsigned index;
      index = int'(source_turn_q) + offset;
      if (index >= NUM_SOURCE) begin
        index = index - (NUM_SOURCE - 1);
      end
      // Check the index before the read so that synthesis sees it bounded
      if (index < NUM_SOURCE) begin
        if (!source_any && candidate[index]) begin
          source_any  = 1'b1;
          source_pick = SOURCE_W'(index);
        end
      end
    end
    if (!source_any && candidate[SOURCE_DUMP]) begin
      source_any  = 1'b1;
      source_pick = SOURCE_W'(SOURCE_DUMP);
    end
  end

  assign decide = source_any && !store;
  assign accept = grant_q != '0;

  assign dump_ready_o = grant_q[SOURCE_DUMP];
  assign tbase_ready_o = grant_q[SOURCE_TBASE];
  assign sync_ready_o = grant_q[SOURCE_SYNC];
  assign acq_ready_o = grant_q[SOURCE_ACQ];
  assign take_error = grant_q[SOURCE_ERROR];

  assign full = count_q == COUNT_W'(FIFO_RECORDS);
  assign store = accept && !full;

  // RECORD FORMATS
  rec_t dump_record;
  rec_t error_record;
  rec_t record;

  always_comb begin
    words_t words;
    words = '0;
    dump_record = '0;
    dump_record.slot = 8'(dump_i.slot);
    dump_record.sample_time = dump_i.sample_time[REC_TIME_W-1:0];
    dump_record.flags[DUMP_F_GEN_LO+:GEN_W] = dump_i.generation;
    dump_record.flags[DUMP_F_BAND] = dump_i.band;
    if (dump_i.kind == DUMP_KIND_STATUS) begin
      dump_record.kind = REC_STATUS;
      dump_record.aux = 16'(dump_i.status);
      words[0] = dump_i.epoch;
    end else begin
      dump_record.kind = REC_DUMP;
      dump_record.aux = dump_i.epoch[15:0];
      dump_record.flags[DUMP_F_FIRST] = dump_i.flags.first;
      dump_record.flags[DUMP_F_INVALID] = dump_i.flags.invalid;
      dump_record.flags[DUMP_F_SHORT] = dump_i.flags.short_int;
      dump_record.flags[DUMP_F_PARTIAL] = dump_i.flags.partial_valid;
      dump_record.flags[DUMP_F_RATE_APPLIED] = dump_i.rate_applied;
      dump_record.flags[DUMP_F_MODE_APPLIED] = dump_i.mode_applied;
      dump_record.flags[DUMP_F_PROFILE_LO+:PROFILE_W] = dump_i.profile;
      words[0] = dump_i.total.e_i;
      words[1] = dump_i.total.e_q;
      words[2] = dump_i.total.p_i;
      words[3] = dump_i.total.p_q;
      words[4] = dump_i.total.l_i;
      words[5] = dump_i.total.l_q;
      words[6] = dump_i.partial.e_i;
      words[7] = dump_i.partial.e_q;
      words[8] = dump_i.partial.p_i;
      words[9] = dump_i.partial.p_q;
      words[10] = dump_i.partial.l_i;
      words[11] = dump_i.partial.l_q;
    end
    dump_record.payload = words;
  end

  always_comb begin
    words_t words;
    words = '0;
    if (code_pick < CODE_W'(NUM_CODE)) begin
      words[0] = 32'(pending_q[code_pick]);
    end
    error_record = '0;
    error_record.kind = REC_ERROR;
    error_record.slot = REC_NO_SLOT;
    error_record.aux = 16'(code_pick) + 16'd1;
    error_record.sample_time = sample_count_i[REC_TIME_W-1:0];
    error_record.payload = words;
  end

  always_comb begin
    unique case (pick_q)
      SOURCE_W'(SOURCE_DUMP):  record = dump_record;
      SOURCE_W'(SOURCE_TBASE): record = tbase_rec_i;
      SOURCE_W'(SOURCE_SYNC):  record = sync_rec_i;
      SOURCE_W'(SOURCE_ACQ):   record = acq_rec_i;
      default:                 record = error_record;
    endcase
  end

  // NUMBERING AND STAGE
  logic   [          31:0] sequence_q;
  image_t                  stage_q;
  logic   [ROW_ADDR_W-1:0] write_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_turn_q <= SOURCE_W'(SOURCE_DUMP + 1);
      dump_turn_q <= 1'b1;
      grant_q <= '0;
      pick_q <= '0;
      sequence_q <= '0;
      row0_q <= 1'b0;
      row1_q <= 1'b0;
      count_q <= '0;
      write_row_q <= '0;
    end else begin
      grant_q <= '0;
      if (decide) begin
        grant_q[source_pick] <= 1'b1;
        pick_q <= source_pick;
        dump_turn_q <= int'(source_pick) != SOURCE_DUMP;
        if (int'(source_pick) != SOURCE_DUMP) begin
          source_turn_q <= (int'(source_pick) == NUM_SOURCE - 1) ? SOURCE_W'(SOURCE_DUMP + 1) :
              source_pick + 1'b1;
        end
      end
      if (accept) begin
        sequence_q <= sequence_q + 1'b1;
      end
      row0_q  <= store;
      row1_q  <= row0_q;
      count_q <= count_q + COUNT_W'(store) - COUNT_W'(free_i);
      if (row0_q || row1_q) begin
        write_row_q <= write_row_q + 1'b1;
      end
    end
  end

  // The stage is data only. It is written on a store and read in the two cycles after.
  always_ff @(posedge clk_i) begin
    if (store) begin
      stage_q <= '{
          payload: record.payload,
          aux: record.aux,
          sample_time: record.sample_time,
          seq_number: sequence_q,
          flags: record.flags,
          slot: record.slot,
          kind: record.kind
      };
    end
  end

  // FIFO WRITE PORT
  logic [IMAGE_W-1:0] image;

  assign image = stage_q;
  assign ram_we_o = row0_q || row1_q;
  assign ram_waddr_o = write_row_q;
  assign ram_wdata_o = row1_q ? image[IMAGE_W-1:ROW_W] : image[ROW_W-1:0];
  assign commit_o = row1_q;

  assign drop_o = accept && full;
  assign drop_type_o = record.kind;
  assign next_seq_o = sequence_q;

  // Fields of the dump that the record does not carry
  logic unused_dump;
  assign unused_dump = ^{dump_i.int_len, dump_i.carr_rate, dump_i.code_rate, dump_i.epoch[31:16],
                         sample_count_i[TIME_W-1:REC_TIME_W]};

  // ASSERTIONS
  logic [NUM_CODE-1:0] saturated;

  always_comb begin
    for (int unsigned code = 0; code < NUM_CODE; code++) begin
      saturated[code] = pending_q[code] == '1;
    end
  end

  `LMK_ASSERT(a_fifo_no_overflow, count_q <= COUNT_W'(FIFO_RECORDS), clk_i, rst_ni)
  `LMK_ASSERT(a_fifo_no_underflow, !(free_i && (count_q == '0) && !store), clk_i, rst_ni)
  `LMK_ASSERT(a_rows_in_pairs, !(row0_q && row1_q), clk_i, rst_ni)
  `LMK_ASSERT(a_error_no_saturation, (error_i & saturated) == '0, clk_i, rst_ni)
  `LMK_ASSERT(a_code_pick_range, error_any |-> (code_pick < CODE_W'(NUM_CODE)), clk_i, rst_ni)
  `LMK_ASSERT(a_turn_range, (int'(source_turn_q) < NUM_SOURCE) && (int'(source_turn_q) != SOURCE_DUMP),
              clk_i, rst_ni)
  `LMK_ASSERT(a_grant_onehot, $onehot0(grant_q), clk_i, rst_ni)
  `LMK_ASSERT(a_grant_offered, (grant_q & ~request) == '0, clk_i, rst_ni)
  `LMK_ASSERT(a_grant_source, !accept || grant_q[pick_q], clk_i, rst_ni)
  `LMK_ASSERT(a_grant_after_row, !(accept && row0_q), clk_i, rst_ni)
  `LMK_ASSERT(a_image_layout, IMAGE_W == $bits(image_t), clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_dump_handshake, dump_i.valid, dump_ready_o, dump_i, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_tbase_handshake, tbase_valid_i, tbase_ready_o, tbase_rec_i, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_sync_handshake, sync_valid_i, sync_ready_o, sync_rec_i, clk_i, rst_ni)
  `LMK_ASSERT_HANDSHAKE(a_acq_handshake, acq_valid_i, acq_ready_o, acq_rec_i, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_we_known, ram_we_o, clk_i, rst_ni)
  `LMK_COVER(c_drop, drop_o, clk_i, rst_ni)
  `LMK_COVER(c_error_merged, take_error && (pending_q[code_pick] > 8'd1), clk_i, rst_ni)
  `LMK_COVER(c_all_sources, &request, clk_i, rst_ni)

endmodule
