// Walk of the attitude pair table at a TIC close, and the DIFF records it writes.
module lmk_att_walk
  import lmk_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_att_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   start_i,       // TIC close with an enabled entry
    input  logic        [            TIME_W-1:0]   tic_sample_i,
    input  logic        [                  15:0]   tic_number_i,
    input  pair_entry_t [          NUM_PAIR-1:0]   table_i,
    input  logic        [NUM_PAIR-1:0][31:0]       offset_i,
    input  logic        [           SHARE_W-1:0]   share_i,
    input  logic        [       THRESHOLD_W-1:0]   threshold_i,
    input  logic                                   clear_i,       // entry written this cycle
    input  pair_index_t                            clear_pair_i,
    output logic        [          2*SLOT_W-1:0]   read_slots_o,
    input  slot_view_t  [                   1:0]   slot_i,
    output pair_index_t                            read_pair_o,
    input  logic        [           COUNT_W-1:0]   disagree_i,
    input  logic        [           COUNT_W-1:0]   compared_i,
    output logic                                   busy_o,
    output logic                                   slip_o,        // one result flagged SLIP
    output rec_t                                   rec_o,
    output logic                                   rec_valid_o,
    input  logic                                   rec_ready_i
);

  `include "lmk_assert.svh"

  localparam int unsigned WORDS = REC_PAYLOAD_W / 32;
  localparam int unsigned RESULT_WORDS = 3;
  localparam int unsigned SLOT_COUNT_W = $clog2(DIFF_PER_REC + 1);

  // WALK STATE
  logic                     busy_q;
  logic                     issuing_q;
  logic                     waiting_q;  // a record of the walk waits for the timebase
  logic                     ending_q;   // the last record has been formed or is on its way
  pair_index_t              index_q;
  logic [             1:0]  group_q;    // enabled entries issued into the open record
  logic [    REC_TIME_W-1:0] tic_sample_q;
  logic [              15:0] tic_number_q;
  logic [        TIME_W-1:0] previous_q;  // T of the previous walk
  logic [   TIC_SPACING_W-1:0] spacing_q;
  logic                     gap_q;
  logic                     rec_valid_q;
  logic                     accept;
  logic                     issue;
  walk_item_t               item;
  logic [NUM_PAIR-1:0]      enables;
  logic [NUM_PAIR-1:0]      after_mask;

  assign accept = rec_valid_q && rec_ready_i;
  assign issue = issuing_q && !waiting_q;

  // SPACING AND GAP
  // T - Tp is formed over two cycles, first T into a register of its own, because the timebase's
  // register lies across the die, then in three parts that each subtract alone. The timebase
  // holds T from the cycle after the due strobe until after the close, and Tp changes only at a
  // start, so the parts are current whenever a walk starts.
  localparam int unsigned MIDDLE_W = (TIME_W - GAP_LSB) / 2;
  localparam int unsigned TOP_W = TIME_W - GAP_LSB - MIDDLE_W;

  logic [ TIME_W-1:0] sample_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  GAP_LSB:0] low_q;     // borrow on top, the two low bits are zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ MIDDLE_W:0] middle_q;  // before the borrow from below, own borrow on top
  logic [TOP_W-1:0]   top_q;     // before the borrow from below
  logic               gap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      low_q <= '0;
      middle_q <= '0;
      top_q <= '0;
    end else begin
      sample_q <= tic_sample_i;
      low_q <= {1'b0, sample_q[GAP_LSB-1:0]} - {1'b0, previous_q[GAP_LSB-1:0]};
      middle_q <= {1'b0, sample_q[GAP_LSB+:MIDDLE_W]} - {1'b0, previous_q[GAP_LSB+:MIDDLE_W]};
      top_q <= sample_q[TIME_W-1-:TOP_W] - previous_q[TIME_W-1-:TOP_W];
    end
  end

  // A part of the difference is zero exactly when the part before the borrow equals the borrow
  // from below, and then its own borrow passes on unchanged.
  assign gap = (middle_q[MIDDLE_W-1:0] != MIDDLE_W'(low_q[GAP_LSB]))
      || (top_q != TOP_W'(middle_q[MIDDLE_W]));

  always_comb begin
    for (int unsigned p = 0; p < NUM_PAIR; p++) begin
      enables[p] = table_i[p].enable;
      after_mask[p] = p > int'(index_q);
    end
  end

  // ISSUE
  always_comb begin
    pair_entry_t entry;
    entry = (int'(index_q) < NUM_PAIR) ? table_i[index_q] : '0;
    item = '0;
    item.valid = issue;
    item.enable = entry.enable;
    item.pair = index_q;
    item.offset = (int'(index_q) < NUM_PAIR) ? offset_i[index_q] : '0;
    item.last = (enables & after_mask) == '0;
    item.close = (entry.enable && (group_q == 2'd3)) || (int'(index_q) == NUM_PAIR - 1);
    read_slots_o = {entry.slot_b, entry.slot_a};
  end

  assign read_pair_o = index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      issuing_q <= 1'b0;
      waiting_q <= 1'b0;
      ending_q <= 1'b0;
      index_q <= '0;
      group_q <= '0;
      tic_sample_q <= '0;
      tic_number_q <= '0;
      previous_q <= '0;
      spacing_q <= '0;
      gap_q <= 1'b0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        issuing_q <= 1'b1;
        waiting_q <= 1'b0;
        ending_q <= 1'b0;
        index_q <= '0;
        group_q <= '0;
        tic_sample_q <= sample_q[REC_TIME_W-1:0];
        tic_number_q <= tic_number_i;
        previous_q <= sample_q;
        spacing_q <= low_q[GAP_LSB-1:2];
        gap_q <= gap;
      end else begin
        if (issue) begin
          index_q <= index_q + 1'b1;
          if (item.enable) begin
            group_q <= group_q + 1'b1;
          end
          if (item.close) begin
            group_q <= '0;
            if (item.last) begin
              issuing_q <= 1'b0;
              ending_q <= 1'b1;
            end else begin
              waiting_q <= 1'b1;
            end
          end
        end
        if (accept) begin
          waiting_q <= 1'b0;
          if (ending_q) begin
            busy_q <= 1'b0;
            ending_q <= 1'b0;
          end
        end
      end
    end
  end

  assign busy_o = busy_q;

  // SLIP HISTORY
  slip_hist_t [NUM_PAIR-1:0] history_q;
  slip_hist_t                history_read_q;

  // STAGE 1: ENTRY, SLOTS, COUNTS AND HISTORY READ
  walk_item_t item1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item1_q <= '0;
      history_read_q <= '0;
    end else begin
      item1_q <= item;
      history_read_q <= (int'(index_q) < NUM_PAIR) ? history_q[index_q] : '0;
    end
  end

  // STAGE 2: RAW DIFFERENCE, RATE DIFFERENCE, FLAGS AND HALF-CYCLE STATE
  walk_item_t                    item2_q;
  logic       [CARR_PHASE_W-1:0] raw2_q;
  logic       [ RATE_DIFF_W-1:0] rate2_q;
  logic                          missing2_q;
  logic                          unlocked2_q;
  logic                          restart2_q;
  logic                          half2_q;
  logic                          undecided2_q;
  logic       [     COUNT_W-1:0] disagree2_q;
  logic       [     COUNT_W-1:0] compared2_q;
  slip_hist_t                    history2_q;
  logic       [     SHARE_W-1:0] share;
  logic                          half;
  logic                          whole;

  always_comb begin
    share = share_i;
    if (share < SHARE_W'(SHARE_MIN)) begin
      share = SHARE_W'(SHARE_MIN);
    end else if (share > SHARE_W'(SHARE_MAX)) begin
      share = SHARE_W'(SHARE_MAX);
    end
    half  = disagree_i >= share;
    whole = (compared_i - disagree_i) >= share;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item2_q <= '0;
      raw2_q <= '0;
      rate2_q <= '0;
      missing2_q <= 1'b0;
      unlocked2_q <= 1'b0;
      restart2_q <= 1'b0;
      half2_q <= 1'b0;
      undecided2_q <= 1'b0;
      disagree2_q <= '0;
      compared2_q <= '0;
      history2_q <= '0;
    end else begin
      item2_q <= item1_q;
      raw2_q <= slot_i[0].phase - slot_i[1].phase;
      rate2_q <= RATE_DIFF_W'(signed'(slot_i[0].rate)) - RATE_DIFF_W'(signed'(slot_i[1].rate));
      missing2_q <= !slot_i[0].latched || !slot_i[1].latched;
      unlocked2_q <= !slot_i[0].locked || !slot_i[1].locked;
      restart2_q <= slot_i[0].restarted || slot_i[1].restarted;
      half2_q <= half;
      undecided2_q <= !half && !whole;
      disagree2_q <= disagree_i;
      compared2_q <= compared_i;
      history2_q <= history_read_q;
    end
  end

  // STAGE 3: DIFFERENCE BEFORE LIMITING, CHANGE SINCE THE LAST WALK, RATE SUM
  walk_item_t                     item3_q;
  logic       [ CARR_PHASE_W-1:0] full3_q;
  logic       [ CARR_PHASE_W-1:0] change3_q;
  logic       [  RATE_SUM_W-1:0]  rate_sum3_q;
  logic                           checked3_q;
  pair_flags_t                    flags3_q;
  logic       [      COUNT_W-1:0] disagree3_q;
  logic       [      COUNT_W-1:0] compared3_q;
  logic       [ CARR_PHASE_W-1:0] half_cycle;
  logic                           fault2;

  assign half_cycle = half2_q ? CARR_PHASE_W'(32'h8000) : '0;
  assign fault2 = missing2_q || unlocked2_q || restart2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item3_q <= '0;
      full3_q <= '0;
      change3_q <= '0;
      rate_sum3_q <= '0;
      checked3_q <= 1'b0;
      flags3_q <= '0;
      disagree3_q <= '0;
      compared3_q <= '0;
    end else begin
      item3_q <= item2_q;
      full3_q <= raw2_q - CARR_PHASE_W'(signed'(item2_q.offset)) + half_cycle;
      change3_q <= raw2_q - history2_q.raw;
      rate_sum3_q <= RATE_SUM_W'(signed'(history2_q.rate_diff)) + RATE_SUM_W'(signed'(rate2_q));
      checked3_q <= history2_q.valid && !gap_q && !fault2;
      flags3_q <= '0;
      flags3_q.half <= half2_q;
      flags3_q.undecided <= undecided2_q;
      flags3_q.missing <= missing2_q;
      flags3_q.unlocked <= unlocked2_q;
      flags3_q.restart <= restart2_q;
      flags3_q.fresh <= !(history2_q.valid && !gap_q && !fault2);
      disagree3_q <= disagree2_q;
      compared3_q <= compared2_q;
    end
  end

  // History write, two cycles after the read of the same entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      if (item2_q.valid) begin
        history_q[item2_q.pair].valid <= item2_q.enable && !fault2;
        history_q[item2_q.pair].raw <= raw2_q;
        history_q[item2_q.pair].rate_diff <= rate2_q;
      end
      if (clear_i) begin
        history_q[clear_pair_i].valid <= 1'b0;
      end
    end
  end

  // STAGE 4: PARTIAL PRODUCTS AND THE LIMITED DIFFERENCE
  // The spacing is split into three pieces, so each multiplier is 35 by 9 bits.
  localparam int unsigned PIECES = 3;
  localparam int unsigned PIECE_W = (TIC_SPACING_W + PIECES - 1) / PIECES;
  localparam int unsigned PARTIAL_W = RATE_SUM_W + PIECE_W + 1;

  walk_item_t                                        item4_q;
  logic        [PIECES-1:0][         PARTIAL_W-1:0]  partial4_q;
  logic        [PIECES*PIECE_W-1:0]                  spacing_wide;
  logic        [        CARR_PHASE_W-1:0]   change4_q;
  logic        [                    31:0]   difference4_q;
  logic                                     checked4_q;
  pair_flags_t                              flags4_q;
  logic        [             COUNT_W-1:0]   disagree4_q;
  logic        [             COUNT_W-1:0]   compared4_q;
  logic                                     full_high;
  logic                                     full_low;

  // The difference fits 32 bits when its top 17 bits agree.
  assign spacing_wide = (PIECES * PIECE_W)'(spacing_q);
  assign full_high = !full3_q[CARR_PHASE_W-1] && (full3_q[CARR_PHASE_W-2:31] != '0);
  assign full_low = full3_q[CARR_PHASE_W-1] && (full3_q[CARR_PHASE_W-2:31] != '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item4_q <= '0;
      partial4_q <= '0;
      change4_q <= '0;
      difference4_q <= '0;
      checked4_q <= 1'b0;
      flags4_q <= '0;
      disagree4_q <= '0;
      compared4_q <= '0;
    end else begin
      item4_q <= item3_q;
      for (int unsigned piece = 0; piece < PIECES; piece++) begin
        partial4_q[piece] <= signed'(rate_sum3_q)
            * signed'({1'b0, spacing_wide[piece*PIECE_W+:PIECE_W]});
      end
      change4_q <= change3_q;
      checked4_q <= checked3_q;
      flags4_q <= flags3_q;
      disagree4_q <= disagree3_q;
      compared4_q <= compared3_q;
      if (flags3_q.missing) begin
        difference4_q <= '0;
      end else if (full_high) begin
        difference4_q <= 32'h7FFFFFFF;
        flags4_q.sat <= 1'b1;
      end else if (full_low) begin
        difference4_q <= 32'h80000000;
        flags4_q.sat <= 1'b1;
      end else begin
        difference4_q <= full3_q[31:0];
      end
    end
  end

  // STAGE 5: PREDICTED CHANGE, THE TRAPEZOID TIMES THE SPACING
  walk_item_t                          item5_q;
  logic signed [      PRODUCT_W-1:0]   product5_q;
  logic        [   CARR_PHASE_W-1:0]   change5_q;
  logic        [               31:0]   difference5_q;
  logic                                checked5_q;
  pair_flags_t                         flags5_q;
  logic        [        COUNT_W-1:0]   disagree5_q;
  logic        [        COUNT_W-1:0]   compared5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item5_q <= '0;
      product5_q <= '0;
      change5_q <= '0;
      difference5_q <= '0;
      checked5_q <= 1'b0;
      flags5_q <= '0;
      disagree5_q <= '0;
      compared5_q <= '0;
    end else begin
      item5_q <= item4_q;
      product5_q <= PRODUCT_W'(signed'(partial4_q[0]))
          + (PRODUCT_W'(signed'(partial4_q[1])) <<< PIECE_W)
          + (PRODUCT_W'(signed'(partial4_q[2])) <<< (2 * PIECE_W));
      change5_q <= change4_q;
      difference5_q <= difference4_q;
      checked5_q <= checked4_q;
      flags5_q <= flags4_q;
      disagree5_q <= disagree4_q;
      compared5_q <= compared4_q;
    end
  end

  // STAGE 6: RESIDUAL
  /* verilator lint_off UNUSEDSIGNAL */
  walk_item_t                          item6_q;  // the offset is used up
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [     RESIDUAL_W-1:0]   residual6_q;
  logic        [               31:0]   difference6_q;
  logic                                checked6_q;
  pair_flags_t                         flags6_q;
  logic        [        COUNT_W-1:0]   disagree6_q;
  logic        [        COUNT_W-1:0]   compared6_q;
  logic signed [     RESIDUAL_W-1:0]   predicted;

  assign predicted = RESIDUAL_W'(product5_q >>> TRAPEZOID_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item6_q <= '0;
      residual6_q <= '0;
      difference6_q <= '0;
      checked6_q <= 1'b0;
      flags6_q <= '0;
      disagree6_q <= '0;
      compared6_q <= '0;
    end else begin
      item6_q <= item5_q;
      residual6_q <= RESIDUAL_W'(signed'(change5_q)) - predicted;
      difference6_q <= difference5_q;
      checked6_q <= checked5_q;
      flags6_q <= flags5_q;
      disagree6_q <= disagree5_q;
      compared6_q <= compared5_q;
    end
  end

  // STAGE 7: SLIP TEST AND THE RESULT
  logic        [RESIDUAL_W-1:0] magnitude;
  logic                         slip;
  logic        [          31:0] residual_word;
  diff_result_t                 result;

  assign magnitude = residual6_q[RESIDUAL_W-1] ? -residual6_q : residual6_q;
  assign slip = checked6_q && (magnitude > RESIDUAL_W'(threshold_i));

  always_comb begin
    if (!checked6_q) begin
      residual_word = '0;
    end else if (!residual6_q[RESIDUAL_W-1] && (residual6_q[RESIDUAL_W-2:31] != '0)) begin
      residual_word = 32'h7FFFFFFF;
    end else if (residual6_q[RESIDUAL_W-1] && (residual6_q[RESIDUAL_W-2:31] != '1)) begin
      residual_word = 32'h80000000;
    end else begin
      residual_word = residual6_q[31:0];
    end

    result = '0;
    result.difference = difference6_q;
    result.pair = item6_q.pair;
    result.flags = flags6_q;
    result.flags.slip = slip;
    result.disagree = disagree6_q;
    result.compared = compared6_q;
    result.residual = residual_word;
  end

  assign slip_o = item6_q.valid && item6_q.enable && slip;

  // RECORD ASSEMBLY
  typedef logic [WORDS-1:0][31:0] words_t;

  words_t                   words_q;
  logic  [SLOT_COUNT_W-1:0] count_q;
  rec_t                     rec_q;
  words_t                   words_next;
  logic  [SLOT_COUNT_W-1:0] count_next;
  logic                     store;

  assign store = item6_q.valid && item6_q.enable;

  always_comb begin
    words_next = words_q;
    count_next = count_q;
    if (store) begin
      for (int unsigned j = 0; j < DIFF_PER_REC; j++) begin
        if (int'(count_q) == j) begin
          words_next[RESULT_WORDS*j+:RESULT_WORDS] = result;
        end
      end
      count_next = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      count_q <= '0;
      rec_valid_q <= 1'b0;
    end else begin
      if (accept) begin
        rec_valid_q <= 1'b0;
      end
      if (item6_q.valid && item6_q.close && (count_next != '0)) begin
        words_q <= '0;
        count_q <= '0;
        rec_valid_q <= 1'b1;
      end else begin
        words_q <= words_next;
        count_q <= count_next;
      end
    end
  end

  // Record contents need no reset, as they are qualified by rec_valid_q.
  always_ff @(posedge clk_i) begin
    if (item6_q.valid && item6_q.close && (count_next != '0)) begin
      rec_q <= '0;
      rec_q.kind <= REC_DIFF;
      rec_q.slot <= REC_NO_SLOT;
      rec_q.flags[DIFF_F_COUNT_LO+:3] <= 3'(count_next);
      rec_q.flags[DIFF_F_LAST] <= item6_q.last;
      rec_q.sample_time <= tic_sample_q;
      rec_q.aux <= tic_number_q;
      rec_q.payload <= words_next;
    end
  end

  assign rec_o = rec_q;
  assign rec_valid_o = rec_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PRODUCT_W-1:0] product_check;  // the product in one multiply, modulo 2^61
  logic [   TIME_W-1:0] delta_check;    // T - Tp in one subtraction

  assign product_check = PRODUCT_W'(signed'(rate_sum3_q)) * PRODUCT_W'(spacing_q);
  assign delta_check = tic_sample_i - previous_q;
`endif

  `LMK_ASSERT_HANDSHAKE(a_rec_handshake, rec_valid_o, rec_ready_i, rec_o, clk_i, rst_ni)
  `LMK_ASSERT(a_start_idle, !(start_i && busy_q), clk_i, rst_ni)
  `LMK_ASSERT(a_start_sample, !start_i || ((tic_sample_i == sample_q) && $stable(sample_q)), clk_i,
              rst_ni)
  `LMK_ASSERT(a_start_delta,
              !start_i || ((low_q[GAP_LSB-1:0] == delta_check[GAP_LSB-1:0])
                           && (gap == (delta_check[TIME_W-1:GAP_LSB] != '0))), clk_i, rst_ni)
  `LMK_ASSERT(a_record_free, !(item6_q.valid && item6_q.close && (count_next != '0) && rec_valid_q),
              clk_i, rst_ni)
  `LMK_ASSERT(a_count_bound, int'(count_q) < DIFF_PER_REC, clk_i, rst_ni)
  `LMK_ASSERT(a_index_bound, !issue || (int'(index_q) < NUM_PAIR), clk_i, rst_ni)
  `LMK_ASSERT(a_rec_in_walk, !rec_valid_q || busy_q, clk_i, rst_ni)
  `LMK_ASSERT(a_clear_idle, !(clear_i && busy_q), clk_i, rst_ni)
  `LMK_ASSERT(a_product, !item5_q.valid || (product5_q == $past(product_check, 2)), clk_i, rst_ni)
  `LMK_ASSERT(a_issue_accept, !(issue && accept), clk_i, rst_ni)
  `LMK_ASSERT(a_close_record,
              !(item6_q.valid && item6_q.close && item6_q.last) || (count_next != '0), clk_i,
              rst_ni)
  `LMK_COVER(c_saturate, item4_q.valid && flags4_q.sat, clk_i, rst_ni)
  `LMK_COVER(c_slip, slip_o, clk_i, rst_ni)
  `LMK_COVER(c_full_walk, issue && (int'(index_q) == NUM_PAIR - 1) && item.enable, clk_i, rst_ni)

endmodule
