// Sample counter, cycle time, TICs and latch collection, PPS and event tags.
module lmk_tbase
  import lmk_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_cfg_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          strobe_i,
    input  tbase_cfg_t                    cfg_i,
    output tbase_status_t                 status_o,
    input  logic          [NUM_EVENT-1:0] event_i,
    output logic                          pps_o,
    output logic          [   TIME_W-1:0] sample_count_o,
    output tic_t                          tic_o,
    input  latch_t                        latch_i,
    output logic                          latch_ready_o,
    input  logic          [ NUM_SLOT-1:0] slot_running_i,
    output rec_t                          rec_o,
    output logic                          rec_valid_o,
    input  logic                          rec_ready_i,
    input  rec_t                          diff_rec_i,
    input  logic                          diff_valid_i,
    output logic                          diff_ready_o,
    input  logic                          att_busy_i,
    output logic                          tic_closed_o,
    output logic                          tic_skipped_o,
    output logic                          event_o,
    output logic                          event_missed_o
);

  `include "lmk_assert.svh"

  // Cycles from the due strobe to the close of a TIC. Covers a T on the first sample of a GPS
  // block: 504 cycles to the block's last strobe, 384 for the GPS chain, 512 of schedule wait
  // and 136 for processing and the latch path.
  localparam int unsigned TIC_WINDOW = 1536;
  localparam int unsigned WINDOW_W = $clog2(TIC_WINDOW + 1);
  localparam int unsigned WORDS = REC_PAYLOAD_W / 32;
  localparam int unsigned EVENT_W = (NUM_EVENT > 1) ? $clog2(NUM_EVENT) : 1;

  typedef logic [WORDS-1:0][31:0] words_t;

  // SAMPLE COUNTER AND CYCLE TIME
  // The upper half takes its increment from a register that follows it a cycle behind, because
  // the lower half wraps only every 2^32 strobes.
  localparam int unsigned COUNT_LOW_W = TIME_W / 2;
  localparam int unsigned COUNT_HIGH_W = TIME_W - COUNT_LOW_W;

  logic [      TIME_W-1:0] count_q;
  logic [COUNT_HIGH_W-1:0] count_upper_inc_q;
  logic [      TIME_W-1:0] odd_time_q;
  logic [      TIME_W-1:0] cycle_time;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      count_upper_inc_q <= COUNT_HIGH_W'(1);
      odd_time_q <= '1;
    end else begin
      count_upper_inc_q <= count_q[TIME_W-1:COUNT_LOW_W] + 1'b1;
      if (strobe_i) begin
        count_q[COUNT_LOW_W-1:0] <= count_q[COUNT_LOW_W-1:0] + 1'b1;
        if (count_q[COUNT_LOW_W-1:0] == '1) begin
          count_q[TIME_W-1:COUNT_LOW_W] <= count_upper_inc_q;
        end
        odd_time_q <= {count_q[TIME_W-2:0], 1'b1};
      end
    end
  end

  assign cycle_time = strobe_i ? {count_q[TIME_W-2:0], 1'b0} : odd_time_q;

  // Event tags start from N - 2, which steps beside the counter in the same two halves. It is not
  // formed from count_q, whose flops already drive the sample count across the die.
  localparam int unsigned BASE_W = TIME_W - 1;
  localparam int unsigned BASE_LOW_W = BASE_W / 2;
  localparam int unsigned BASE_HIGH_W = BASE_W - BASE_LOW_W;

  logic [     BASE_W-1:0] tag_base_q;
  logic [BASE_HIGH_W-1:0] tag_upper_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_base_q <= '1 - 1'b1;
      tag_upper_inc_q <= '0;
    end else begin
      tag_upper_inc_q <= tag_base_q[BASE_W-1:BASE_LOW_W] + 1'b1;
      if (strobe_i) begin
        tag_base_q[BASE_LOW_W-1:0] <= tag_base_q[BASE_LOW_W-1:0] + 1'b1;
        if (tag_base_q[BASE_LOW_W-1:0] == '1) begin
          tag_base_q[BASE_W-1:BASE_LOW_W] <= tag_upper_inc_q;
        end
      end
    end
  end

  // TIC SOURCES
  // The periodic sum is formed in two halves, with the upper half chosen by the carry of the
  // lower. The period is below 2^32, so the upper half only ever adds that carry. The period is
  // taken from a copy one cycle behind the register file, because the register file's flops sit
  // far across the die and the sum would not close behind them.
  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned QUAD_W = HALF_W - 2;  // lower half above the two zero bits
  localparam logic [QUAD_W+HALF_W-1:0] REQUEST_FIRST = (QUAD_W + HALF_W)'(2);  // 8 for N = 0

  logic                     periodic_on_q;
  logic [       TIME_W-1:0] periodic_next_q;
  logic [       HALF_W-1:2] tic_period_q;
  logic [       HALF_W-1:0] periodic_upper_inc;
  logic [         HALF_W:0] periodic_lower_sum;
  logic [       TIME_W-1:0] periodic_sum;
  logic                     periodic_due;
  logic                     request_pending_q;
  logic [       TIME_W-1:0] request_sample_q;
  logic [QUAD_W+HALF_W-1:0] request_next_q;  // in units of 4 samples
  logic                     request_due;
  logic                     due;

  assign periodic_due = periodic_on_q && cfg_i.tic_periodic && strobe_i
                     && (count_q == periodic_next_q);
  assign request_due = request_pending_q && strobe_i && (count_q == request_sample_q);
  assign due = periodic_due || request_due;

  // Next periodic sample
  assign periodic_upper_inc = periodic_next_q[TIME_W-1:HALF_W] + 1'b1;
  assign periodic_lower_sum = {1'b0, periodic_next_q[HALF_W-1:0]} + {1'b0, tic_period_q, 2'b00};
  assign periodic_sum = {
    periodic_lower_sum[HALF_W] ? periodic_upper_inc : periodic_next_q[TIME_W-1:HALF_W],
    periodic_lower_sum[HALF_W-1:0]
  };

  // Requested sample, the first multiple of 4 at or above N + 8. It is kept for the running
  // counter value, so a request only copies it: it steps by 4 on the strobe that leaves a
  // multiple of 4.
  // Its upper half steps in the same way as the counter's, once every 2^30 steps.
  logic [HALF_W-1:0] request_upper_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_next_q <= REQUEST_FIRST;
      request_upper_inc_q <= HALF_W'(1);
    end else begin
      request_upper_inc_q <= request_next_q[QUAD_W+:HALF_W] + 1'b1;
      if (strobe_i && (count_q[1:0] == 2'b00)) begin
        request_next_q[QUAD_W-1:0] <= request_next_q[QUAD_W-1:0] + 1'b1;
        if (request_next_q[QUAD_W-1:0] == '1) begin
          request_next_q[QUAD_W+:HALF_W] <= request_upper_inc_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      periodic_on_q <= 1'b0;
      periodic_next_q <= '0;
      tic_period_q <= '0;
      request_pending_q <= 1'b0;
      request_sample_q <= '0;
    end else begin
      periodic_on_q <= cfg_i.tic_periodic;
      tic_period_q <= cfg_i.tic_period[HALF_W-1:2];
      if (cfg_i.tic_periodic && !periodic_on_q) begin
        periodic_next_q <= {cfg_i.tic_first[TIME_W-1:2], 2'b00};
      end else if (periodic_due) begin
        periodic_next_q <= periodic_sum;
      end

      if (request_due) begin
        request_pending_q <= 1'b0;
      end else if (cfg_i.tic_request && !request_pending_q) begin
        request_pending_q <= 1'b1;
        request_sample_q  <= {request_next_q, 2'b00};
      end
    end
  end

  // TIC STATE
  logic                active_q;
  logic [WINDOW_W-1:0] window_q;
  logic [  TIME_W-1:0] tic_sample_q;
  logic [        15:0] tic_number_q;
  logic [        15:0] closed_number_q;
  logic [         1:0] tic_source_q;  // bit 0 periodic, bit 1 requested
  logic [NUM_SLOT-1:0] expected_q;
  logic [NUM_SLOT-1:0] latched_q;
  logic                tic_record_q;  // TIC record waiting for the output
  logic [        15:0] skipped_q;
  logic [        15:0] late_q;
  logic                tic_open;
  logic                tic_start;
  logic                tic_skip;
  logic                tic_close;
  logic                closed_pulse_q;
  logic                skipped_pulse_q;

  // A TIC stays open while the attitude walk hands over its DIFF records.
  assign tic_open  = active_q || tic_record_q || att_busy_i;
  assign tic_start = due && !tic_open;
  assign tic_skip  = due && tic_open;
  assign tic_close = active_q && (window_q == WINDOW_W'(TIC_WINDOW));

  // LATCH INTAKE AND OUTPUT SELECTION
  logic                             out_free;
  logic                             latch_take;
  logic                             latch_match;
  logic                             take_meas;
  logic                             take_tic;
  logic                             take_diff;
  logic                             take_event;

  logic [NUM_EVENT-1:0]             tag_valid;
  logic [NUM_EVENT-1:0][TIME_W-1:0] tag;
  logic [NUM_EVENT-1:0]             tag_rising;
  logic [NUM_EVENT-1:0]             tag_ready;
  logic [NUM_EVENT-1:0][      15:0] missed_count;
  logic [NUM_EVENT-1:0]             detect;
  logic [NUM_EVENT-1:0]             missed;
  logic [  EVENT_W-1:0]             turn_q;
  logic [  EVENT_W-1:0]             event_pick;
  logic                             event_any;

  rec_t                             rec_q;
  logic                             rec_valid_q;
  logic                             rec_valid_d;
  logic                             free_q;  // output register empty, from the second cycle out of reset
  rec_t                             meas_record;
  rec_t                             tic_record;
  rec_t                             event_record;

  // The output register takes a record only while it is empty, so no source waits on rec_ready_i
  // in the same cycle. The record unit stores at most one record every two cycles, which an empty
  // register still keeps up with.
  assign out_free = free_q;
  assign latch_ready_o = free_q;
  assign latch_take = latch_i.valid && out_free;
  assign latch_match = active_q && (latch_i.tic_number == tic_number_q);

  // Round-robin pick among the event queues
  always_comb begin
    event_any  = 1'b0;
    event_pick = turn_q;
    for (int unsigned offset = 0; offset < NUM_EVENT; offset++) begin
      int unsigned index;
      index = int'(turn_q) + offset;
      if (index >= NUM_EVENT) begin
        index = index - NUM_EVENT;
      end
      // Check the index before the read so that synthesis sees it bounded
      if (index < NUM_EVENT) begin
        if (!event_any && tag_valid[index]) begin
          event_any  = 1'b1;
          event_pick = EVENT_W'(index);
        end
      end
    end
  end

  // DIFF records follow the TIC record and come before the next TIC's latches.
  assign diff_ready_o = free_q && !tic_record_q && !active_q;

  assign take_meas  = latch_take && latch_match;
  assign take_tic   = out_free && !take_meas && tic_record_q;
  assign take_diff  = diff_valid_i && diff_ready_o;
  assign take_event = out_free && !take_meas && !take_tic && !take_diff && event_any;

  always_comb begin
    tag_ready = '0;
    if (take_event) begin
      tag_ready[event_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      window_q <= '0;
      tic_sample_q <= '0;
      tic_number_q <= '0;
      closed_number_q <= '0;
      tic_source_q <= '0;
      expected_q <= '0;
      latched_q <= '0;
      tic_record_q <= 1'b0;
      skipped_q <= '0;
      late_q <= '0;
      closed_pulse_q <= 1'b0;
      skipped_pulse_q <= 1'b0;
      turn_q <= '0;
    end else begin
      closed_pulse_q  <= tic_close;
      skipped_pulse_q <= tic_skip;

      if (tic_start) begin
        active_q <= 1'b1;
        window_q <= WINDOW_W'(1);
        tic_sample_q <= count_q;
        tic_number_q <= tic_number_q + 1'b1;
        tic_source_q <= {request_due, periodic_due};
        expected_q <= slot_running_i;
        latched_q <= '0;
      end else if (tic_close) begin
        active_q <= 1'b0;
        tic_record_q <= 1'b1;
        closed_number_q <= tic_number_q;
      end else if (active_q) begin
        window_q <= window_q + 1'b1;
      end

      if (take_meas) begin
        latched_q[latch_i.slot] <= 1'b1;
      end

      if (take_tic) begin
        tic_record_q <= 1'b0;
      end

      if (tic_skip && (skipped_q != 16'hFFFF)) begin
        skipped_q <= skipped_q + 1'b1;
      end

      if (latch_take && !latch_match && (late_q != 16'hFFFF)) begin
        late_q <= late_q + 1'b1;
      end

      if (take_event) begin
        turn_q <= (int'(event_pick) == NUM_EVENT - 1) ? '0 : event_pick + 1'b1;
      end
    end
  end

  // RECORD FORMATS
  always_comb begin
    words_t words;
    words = '0;
    words[0] = latch_i.epoch;
    words[1] = 32'(latch_i.chip) | (32'(latch_i.ms_in_bit) << 16);
    words[2] = latch_i.code_frac;
    words[3] = latch_i.carr_cycles;
    words[4] = latch_i.carr_frac;
    words[5] = latch_i.carr_rate;
    words[6] = latch_i.code_rate;
    meas_record = '0;
    meas_record.kind = REC_MEAS;
    meas_record.slot = 8'(latch_i.slot);
    meas_record.flags[DUMP_F_GEN_LO+:GEN_W] = latch_i.generation;
    meas_record.flags[DUMP_F_BAND] = latch_i.band;
    meas_record.sample_time = tic_sample_q[REC_TIME_W-1:0];
    meas_record.aux = latch_i.tic_number;
    meas_record.payload = words;
  end

  always_comb begin
    words_t words;
    logic [63:0] latched_wide;
    logic [63:0] expected_wide;
    latched_wide = 64'(latched_q);
    expected_wide = 64'(expected_q);
    words = '0;
    words[0] = tic_sample_q[31:0];
    words[1] = tic_sample_q[63:32];
    words[2] = latched_wide[31:0];
    words[3] = latched_wide[63:32];
    words[4] = expected_wide[31:0];
    words[5] = expected_wide[63:32];
    words[6] = {late_q, skipped_q};
    tic_record = '0;
    tic_record.kind = REC_TIC;
    tic_record.slot = REC_NO_SLOT;
    tic_record.flags[1:0] = tic_source_q;
    tic_record.sample_time = tic_sample_q[REC_TIME_W-1:0];
    tic_record.aux = closed_number_q;
    tic_record.payload = words;
  end

  always_comb begin
    words_t words;
    words = '0;
    words[0] = tag[event_pick][31:0];
    words[1] = tag[event_pick][63:32];
    words[2] = 32'(missed_count[event_pick]);
    event_record = '0;
    event_record.kind = REC_EVENT;
    event_record.slot = REC_NO_SLOT;
    event_record.flags[0] = tag_rising[event_pick];
    event_record.sample_time = tag[event_pick][REC_TIME_W:1];
    event_record.aux = 16'(event_pick);
    event_record.payload = words;
  end

  // OUTPUT REGISTER
  assign rec_valid_d = rec_valid_q ? !rec_ready_i
                     : (take_meas || take_tic || take_diff || take_event);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      free_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid_d;
      free_q <= !rec_valid_d;
    end
  end

  // Record contents need no reset, as they are qualified by rec_valid_q.
  always_ff @(posedge clk_i) begin
    if (take_meas) begin
      rec_q <= meas_record;
    end else if (take_tic) begin
      rec_q <= tic_record;
    end else if (take_diff) begin
      rec_q <= diff_rec_i;
    end else if (take_event) begin
      rec_q <= event_record;
    end
  end

  assign rec_o = rec_q;
  assign rec_valid_o = rec_valid_q;

  // EVENT INPUTS
  for (genvar e = 0; e < NUM_EVENT; e++) begin : g_event
    lmk_tbase_event u_event (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .event_i(event_i[e]),
        .enable_i(cfg_i.event_enable[e]),
        .edge_i(cfg_i.event_edge[e]),
        .strobe_i(strobe_i),
        .base_i(tag_base_q),
        .detect_o(detect[e]),
        .missed_o(missed[e]),
        .missed_count_o(missed_count[e]),
        .tag_valid_o(tag_valid[e]),
        .tag_o(tag[e]),
        .tag_rising_o(tag_rising[e]),
        .tag_ready_i(tag_ready[e])
    );
  end

  // MISS PULSES
  // Misses on both inputs in one cycle leave a backlog, so event_missed_o keeps one pulse per
  // missed edge. The backlog saturates, which takes both pins toggling at nearly every cycle.
  localparam int unsigned BACKLOG_W = 17;

  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

  logic [BACKLOG_W-1:0] miss_backlog_q;
  logic [BACKLOG_W-1:0] backlog_next;
  logic                 miss_pulse;
  logic                 miss_pulse_q;
  logic                 event_q;
  logic [BACKLOG_W-1:0] backlog_left[NUM_EVENT+1];  // next backlog for 0, 1 or 2 misses
  logic [    EVENT_W:0] miss_count;

  // The detections arrive late from the register file's enables, so the next backlog for each
  // count of misses is formed from the backlog alone and the count only picks one.
  always_comb begin
    for (int unsigned n = 0; n <= NUM_EVENT; n++) begin
      logic [BACKLOG_W-1:0] sum;
      sum = miss_backlog_q;
      for (int unsigned e = 0; e < n; e++) begin
        if (sum != BACKLOG_MAX) begin
          sum = sum + 1'b1;
        end
      end
      backlog_left[n] = (sum != '0) ? sum - 1'b1 : '0;
    end
    miss_count = '0;
    for (int unsigned e = 0; e < NUM_EVENT; e++) begin
      miss_count = miss_count + (EVENT_W + 1)'(missed[e]);
    end
  end

  // Check the count before the read so that synthesis sees it bounded
  assign backlog_next = (int'(miss_count) <= NUM_EVENT) ? backlog_left[miss_count]
                      : backlog_left[NUM_EVENT];
  assign miss_pulse = (miss_backlog_q != '0) || (|missed);

  // Both pulses leave a register, one cycle after the detection cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_backlog_q <= '0;
      miss_pulse_q <= 1'b0;
      event_q <= 1'b0;
    end else begin
      miss_backlog_q <= backlog_next;
      miss_pulse_q <= miss_pulse;
      event_q <= |detect;
    end
  end

  // PPS
  logic              pps_on_q;
  logic [TIME_W-1:0] pps_next_q;
  logic [TIME_W-1:0] pps_period_q;  // copy of the period, one cycle behind
  logic              pps_q;
  logic [      31:0] pps_left_q;
  logic              pps_hit;
  logic [  HALF_W:0] pps_lower_sum;
  logic [HALF_W-1:0] pps_upper_sum;
  logic [HALF_W-1:0] pps_upper_carry;  // upper sum with the carry of the lower half
  logic [TIME_W-1:0] pps_sum;

  assign pps_hit = pps_on_q && cfg_i.pps_enable && (cycle_time == pps_next_q);

  // Both upper sums are formed beside the lower one, which picks between them. The period comes
  // from a local copy, as the TIC period does.
  assign pps_lower_sum = {1'b0, pps_next_q[HALF_W-1:0]} + {1'b0, pps_period_q[HALF_W-1:0]};
  assign pps_upper_sum = pps_next_q[TIME_W-1:HALF_W] + pps_period_q[TIME_W-1:HALF_W];
  assign pps_upper_carry = pps_next_q[TIME_W-1:HALF_W] + pps_period_q[TIME_W-1:HALF_W] + 1'b1;
  assign pps_sum = {
    pps_lower_sum[HALF_W] ? pps_upper_carry : pps_upper_sum, pps_lower_sum[HALF_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_on_q <= 1'b0;
      pps_next_q <= '0;
      pps_period_q <= '0;
      pps_q <= 1'b0;
      pps_left_q <= '0;
    end else begin
      pps_on_q <= cfg_i.pps_enable;
      pps_period_q <= cfg_i.pps_period;
      if (!cfg_i.pps_enable) begin
        pps_q <= 1'b0;
        pps_left_q <= '0;
      end else if (!pps_on_q) begin
        pps_next_q <= cfg_i.pps_time;
      end else if (pps_hit) begin
        pps_next_q <= pps_sum;
        pps_q <= cfg_i.pps_width != '0;
        pps_left_q <= cfg_i.pps_width;
      end else if (pps_q) begin
        pps_q <= pps_left_q > 32'd1;
        pps_left_q <= pps_left_q - 1'b1;
      end
    end
  end

  assign pps_o = pps_q;

  // OUTPUTS
  assign sample_count_o = count_q;
  assign tic_o = '{active: active_q, sample : tic_sample_q, number: tic_number_q};
  assign tic_closed_o = closed_pulse_q;
  assign tic_skipped_o = skipped_pulse_q;
  assign event_o = event_q;
  assign event_missed_o = miss_pulse_q;

  always_comb begin
    status_o = '0;
    status_o.sample = count_q;
    status_o.tic_number = closed_number_q;
    status_o.tic_skipped = skipped_q;
    for (int unsigned e = 0; e < NUM_EVENT; e++) begin
      status_o.event_missed[e] = missed_count[e];
    end
  end

  // Bits of the configuration and latch that the timebase does not use
  logic unused_bits;
  assign unused_bits = ^{cfg_i.tic_first[1:0], cfg_i.tic_period[1:0]};

  // ASSERTIONS
  `LMK_ASSERT_HANDSHAKE(a_rec_handshake, rec_valid_o, rec_ready_i, rec_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_rec_valid_known, rec_valid_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_tic_known, tic_o, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_pps_known, pps_o, clk_i, rst_ni)
  `LMK_ASSERT(a_periodic_sum,
              periodic_sum == periodic_next_q + TIME_W'({tic_period_q, 2'b00}), clk_i, rst_ni)
  `LMK_ASSERT(a_request_next, {request_next_q, 2'b00} == ((count_q + TIME_W'(11)) & ~TIME_W'(3)),
              clk_i, rst_ni)
  `LMK_ASSERT(a_tic_aligned, !active_q || (tic_sample_q[1:0] == 2'b00), clk_i, rst_ni)
  `LMK_ASSERT(a_turn_range, int'(turn_q) < NUM_EVENT, clk_i, rst_ni)
  `LMK_ASSERT(a_one_take, $onehot0({take_meas, take_tic, take_diff, take_event}), clk_i, rst_ni)
  `LMK_COVER(c_diff_after_tic, take_diff && $past(take_tic), clk_i, rst_ni)
  `LMK_ASSERT(a_window_bound, window_q <= WINDOW_W'(TIC_WINDOW), clk_i, rst_ni)
  `LMK_ASSERT(a_latch_once, !(take_meas && latched_q[latch_i.slot]), clk_i, rst_ni)
  `LMK_ASSERT(a_latch_slot, !latch_i.valid || (int'(latch_i.slot) < NUM_SLOT), clk_i, rst_ni)
  `LMK_COVER(c_tic_skip, tic_skip, clk_i, rst_ni)
  `LMK_COVER(c_tic_missing, tic_close && (latched_q != expected_q), clk_i, rst_ni)
  `LMK_COVER(c_latch_late, latch_take && !latch_match, clk_i, rst_ni)
  `LMK_COVER(c_both_sources, periodic_due && request_due, clk_i, rst_ni)
  `LMK_COVER(c_pps, pps_hit, clk_i, rst_ni)
  `LMK_COVER(c_double_miss, &missed, clk_i, rst_ni)
  `LMK_ASSERT(a_miss_pulse, (|missed) |=> event_missed_o, clk_i, rst_ni)
  `LMK_ASSERT(a_tag_base, tag_base_q == count_q[TIME_W-2:0] - (TIME_W - 1)'(2), clk_i, rst_ni)
  `LMK_ASSERT(a_odd_time, odd_time_q == {count_q[TIME_W-2:0], 1'b0} - 1'b1, clk_i, rst_ni)
  `LMK_ASSERT(a_free_empty, free_q == ($past(rst_ni) && !rec_valid_q), clk_i, rst_ni)

endmodule
