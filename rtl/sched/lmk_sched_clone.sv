// Clone of a running slot onto an idle target, taken from the source's write-back.
module lmk_sched_clone
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_sched_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  clone_req_t                      clone_i,
    input  ctx_store_t     [NUM_ENGINE-1:0] store_i,
    input  slot_life_t     [  NUM_SLOT-1:0] life_i,
    output clone_seq_req_t                  seq_req_o,
    input  logic                            seq_ready_i,
    input  clone_seq_rsp_t                  seq_rsp_i,
    output ctx_t                            words_o,
    output clone_reserve_t                  reserve_o,
    output clone_status_t                   status_o,
    output clone_event_t                    event_o,
    output logic                            end_o
);

  `include "lmk_assert.svh"

  localparam int unsigned HI_W = CHIP_W + 2;  // signed chip sum, room for the advance and offset
  localparam int unsigned RATE_SHIFT = 6;  // 64 samples a block
  localparam int unsigned RATE_LOW_W = FRAC_W - RATE_SHIFT;
  localparam int unsigned CARR_W = CYC_W + FRAC_W;
  localparam int unsigned SLICE_W = 16;
  localparam int unsigned SLICES = CARR_W / SLICE_W;
  localparam logic signed [31:0] OFFSET_LIMIT = 32'sd65536;  // one chip in 2^-16 chip

  typedef enum logic [3:0] {
    CLONE_IDLE    = 4'd0,
    CLONE_CHECK   = 4'd1,
    CLONE_WAIT    = 4'd2,
    CLONE_ADVANCE = 4'd3,
    CLONE_OFFSET  = 4'd4,
    CLONE_WRAP    = 4'd5,
    CLONE_WRITE   = 4'd6
  } clone_state_e;

  typedef enum logic [1:0] {
    READ_NONE = 2'd0,
    READ_ASK  = 2'd1,
    READ_OUT  = 2'd2,
    READ_HAVE = 2'd3
  } read_state_e;

  clone_state_e                state_q;
  // The start bit is not kept
  // verilator lint_off UNUSEDSIGNAL
  clone_req_t                  req_q;
  // verilator lint_on UNUSEDSIGNAL
  read_state_e                 read_q;
  logic                        read_stale_q;  // the read in flight belongs to an ended clone
  logic          [ SLOT_W-1:0] read_slot_q;
  logic                        write_out_q;
  ctx_param_t                  param_q;
  logic                        latched_q;  // a write-back is in the latch
  logic                        summed_q;  // its low halves are summed, decide now
  logic                        stopped_q;  // the source was not running last cycle
  logic                        pending_q;
  ctx_state_t                  source_q;

  // Code position and carrier phase, summed a half at a time
  logic          [ FRAC_W-1:0] position_lo_q;
  logic                        position_carry_q;
  logic signed   [   HI_W-1:0] position_hi_q;
  logic          [ CARR_W-1:0] carr_q;
  logic                        carr_carry_q;
  logic          [        1:0] slice_q;
  logic                        rate_carry_q;
  logic signed   [   HI_W-1:0] code_length_q;
  logic          [EPOCH_W-1:0] epoch_up_q;
  logic          [EPOCH_W-1:0] epoch_down_q;
  logic          [EPOCH_W-1:0] epoch_q;
  logic          [   MS_W-1:0] ms_q;
  logic          [ FRAC_W-1:0] carr_rate_q;
  clone_status_t               status_q;
  clone_event_t                event_q;
  logic                        end_q;

  // SLOT VIEWS
  // Only the lifecycle state, band, generation and fault report are looked at
  // verilator lint_off UNUSEDSIGNAL
  slot_life_t                  source_life;
  slot_life_t                  target_life;
  // verilator lint_on UNUSEDSIGNAL
  ctx_store_t                  store;
  logic                        source_running;
  logic                        target_busy;
  logic                        reject;
  logic                        candidate;
  logic                        postpone;
  logic                        capture;
  logic signed   [   HI_W-1:0] code_length;
  logic signed   [   HI_W-1:0] advanced_hi;
  logic          [   FRAC_W:0] position_lo_sum;
  logic          [ CARR_W-1:0] carr_source;
  logic          [ CARR_W-1:0] carr_advance;  // 64 times the carrier rate
  logic          [ CARR_W-1:0] carr_offset;
  logic          [SLICE_W-1:0] slice_base;
  logic          [SLICE_W-1:0] slice_term;
  logic          [  SLICE_W:0] slice_sum;
  logic          [  SLICE_W:0] rate_sum;
  logic          [  SLICE_W:0] position_sum;
  logic signed   [   HI_W-1:0] offset_hi;
  logic                        borrow;
  logic                        carry;
  logic signed   [     MS_W:0] ms_step;
  logic                        start;
  logic                        abort;
  logic                        finish;
  logic                        read_failed;

  assign source_life = (req_q.source < SLOT_W'(NUM_SLOT)) ? life_i[req_q.source] : '0;
  assign target_life = (req_q.target < SLOT_W'(NUM_SLOT)) ? life_i[req_q.target] : '0;
  logic [ENGINE_W-1:0] source_engine;

  assign source_engine = slot_engine(req_q.source);

  always_comb begin
    store = '0;
    // Check the index before the read so that synthesis sees it bounded
    if (source_engine < ENGINE_W'(NUM_ENGINE)) begin
      store = store_i[source_engine];
    end
  end
  assign source_running = (source_life.state == SLOT_RUNNING);
  assign target_busy = (target_life.state == SLOT_ARMED) || (target_life.state == SLOT_RUNNING)
      || ((target_life.state == SLOT_FAULTED) && target_life.fault_report);

  // REQUEST CHECKS
  assign reject = (req_q.source >= SLOT_W'(NUM_SLOT)) || (req_q.target >= SLOT_W'(NUM_SLOT))
      || (req_q.source == req_q.target) || (req_q.int_len == '0)
      || (req_q.int_len > LEN_W'(INT_LEN_MAX)) || (req_q.code_offset > OFFSET_LIMIT)
      || (req_q.code_offset < -OFFSET_LIMIT) || target_busy;

  // CAPTURE
  // A store that stops the source carries no usable state, and the lifecycle check then aborts.
  assign candidate = (state_q == CLONE_WAIT) && !latched_q && !summed_q && store.valid
      && (store.slot == req_q.source) && store.write && !store.events.stopped
      && !store.events.start_missed && !store.events.resync_lost;

  // The low halves are summed on the cycle after the store and the epoch test runs on the chip
  // alone on the next, because L x 2^32 has no fraction bits.
  assign code_length = (source_life.band == BAND_GPS) ? HI_W'(GPS_CODE_LEN) : HI_W'(GLO_CODE_LEN);
  assign position_lo_sum = {1'b0, source_q.code.frac}
      + {1'b0, source_q.rates.code_rate[RATE_LOW_W-1:0], RATE_SHIFT'(0)};
  assign advanced_hi = $signed(
      HI_W'(source_q.ctrl.chip)
  ) + $signed(
      HI_W'(source_q.rates.code_rate[FRAC_W-1:RATE_LOW_W])
  ) + $signed(
      HI_W'(position_carry_q)
  );
  assign postpone = pending_q || (advanced_hi >= code_length);
  assign capture = (state_q == CLONE_WAIT) && summed_q && !postpone;

  // A stop counts from the cycle after it is seen, so that a store accepted before it is decided
  // by then. Only a captured store keeps the clone alive.
  assign abort = (state_q == CLONE_WAIT) && stopped_q && !(summed_q && !postpone);

  // CARRIER AND RATE
  // The carrier phase is summed 16 bits a cycle, because a 32-bit ripple sum behind the operand
  // select leaves too little of the clock.
  assign carr_source = {source_q.carr.cycles, source_q.carr.frac};
  assign carr_advance = {
    {(CARR_W - FRAC_W - RATE_SHIFT) {source_q.rates.carr_rate[FRAC_W-1]}},
    source_q.rates.carr_rate,
    RATE_SHIFT'(0)
  };
  assign carr_offset = {{(CARR_W - FRAC_W) {req_q.carr_offset[31]}}, req_q.carr_offset};
  assign slice_base = (state_q == CLONE_ADVANCE)
      ? carr_source[slice_q*SLICE_W+:SLICE_W]
      : carr_q[slice_q*SLICE_W+:SLICE_W];
  assign slice_term = (state_q == CLONE_ADVANCE) ? carr_advance[slice_q*SLICE_W+:SLICE_W]
      : carr_offset[slice_q*SLICE_W+:SLICE_W];
  assign slice_sum = {1'b0, slice_base} + {1'b0, slice_term}
      + (SLICE_W + 1)'((slice_q != '0) && carr_carry_q);
  assign rate_sum = {1'b0, source_q.rates.carr_rate[slice_q[0]*SLICE_W+:SLICE_W]}
      + {1'b0, req_q.freq_offset[slice_q[0]*SLICE_W+:SLICE_W]}
      + (SLICE_W + 1)'(slice_q[0] && rate_carry_q);

  // The code offset is in 2^-16 chip, so only the upper half of the fraction takes it
  assign position_sum = {1'b0, position_lo_q[FRAC_W-1:SLICE_W]} + {1'b0, req_q.code_offset[15:0]};

  // OFFSET AND WRAP
  assign offset_hi = $signed(HI_W'(req_q.code_offset >>> 16));
  assign borrow = position_hi_q < 0;
  assign carry = position_hi_q >= code_length_q;

  // The target's ms-in-bit belongs to its own epoch count, which differs from the source's last
  // epoch raised by the carry or borrow and by behind.
  assign ms_step = $signed(
      {1'b0, source_q.ctrl.ms_in_bit}
  ) + (carry ? 6'sd1 : 6'sd0) - (borrow ? 6'sd1 : 6'sd0) - (source_q.ctrl.behind ? 6'sd1 : 6'sd0);

  assign start = clone_i.start && !status_q.busy;
  assign finish = (state_q == CLONE_WRITE) && write_out_q && seq_rsp_i.done;
  assign read_failed = (read_q == READ_OUT) && !read_stale_q && seq_rsp_i.done && seq_rsp_i.error
      && (state_q != CLONE_IDLE) && (state_q != CLONE_CHECK);

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CLONE_IDLE;
      req_q <= '0;
      status_q <= '0;
      event_q <= '0;
      end_q <= 1'b0;
      latched_q <= 1'b0;
      summed_q <= 1'b0;
      stopped_q <= 1'b0;
      write_out_q <= 1'b0;
      position_lo_q <= '0;
      position_carry_q <= 1'b0;
      position_hi_q <= '0;
      carr_q <= '0;
      carr_carry_q <= 1'b0;
      slice_q <= '0;
      rate_carry_q <= 1'b0;
      code_length_q <= '0;
      epoch_up_q <= '0;
      epoch_down_q <= '0;
      epoch_q <= '0;
      ms_q <= '0;
      carr_rate_q <= '0;
    end else begin
      event_q.valid <= 1'b0;
      end_q <= 1'b0;
      stopped_q <= (state_q == CLONE_WAIT) && !source_running;

      unique case (state_q)
        CLONE_IDLE: begin
          if (start) begin
            state_q <= CLONE_CHECK;
            req_q <= clone_i;
            status_q <= '{busy: 1'b1, default: 1'b0};
          end
        end

        CLONE_CHECK: begin
          if (reject) begin
            state_q <= CLONE_IDLE;
            status_q <= '{rejected: 1'b1, default: 1'b0};
            end_q <= 1'b1;
          end else if (!source_running) begin
            state_q <= CLONE_IDLE;
            status_q <= '{aborted: 1'b1, default: 1'b0};
            end_q <= 1'b1;
          end else begin
            state_q <= CLONE_WAIT;
          end
        end

        // One block of the source's own rates, low halves first
        CLONE_WAIT: begin
          latched_q <= candidate;
          summed_q  <= latched_q;
          if (latched_q) begin
            position_lo_q <= position_lo_sum[FRAC_W-1:0];
            position_carry_q <= position_lo_sum[FRAC_W];
          end
          if (abort) begin
            state_q <= CLONE_IDLE;
            status_q <= '{aborted: 1'b1, default: 1'b0};
            end_q <= 1'b1;
          end else if (capture) begin
            state_q <= CLONE_ADVANCE;
            slice_q <= '0;
            position_hi_q <= advanced_hi;
            code_length_q <= code_length;
          end
        end

        // One block of the source's carrier rate, then the rate plus the frequency offset
        CLONE_ADVANCE: begin
          slice_q <= slice_q + 1'b1;
          carr_q[slice_q*SLICE_W+:SLICE_W] <= slice_sum[SLICE_W-1:0];
          carr_carry_q <= slice_sum[SLICE_W];
          if (slice_q == 2'd0) begin
            epoch_up_q <= source_q.code.epoch + 1'b1;
          end
          if (slice_q == 2'd1) begin
            epoch_down_q <= source_q.code.epoch - 1'b1;
          end
          if (slice_q[1]) begin
            carr_rate_q[slice_q[0]*SLICE_W+:SLICE_W] <= rate_sum[SLICE_W-1:0];
            rate_carry_q <= rate_sum[SLICE_W];
          end
          if (slice_q == 2'(SLICES - 1)) begin
            state_q <= CLONE_OFFSET;
          end
        end

        CLONE_OFFSET: begin
          slice_q <= slice_q + 1'b1;
          carr_q[slice_q*SLICE_W+:SLICE_W] <= slice_sum[SLICE_W-1:0];
          carr_carry_q <= slice_sum[SLICE_W];
          if (slice_q == 2'd0) begin
            position_lo_q[FRAC_W-1:SLICE_W] <= position_sum[SLICE_W-1:0];
            position_carry_q <= position_sum[SLICE_W];
          end
          if (slice_q == 2'd1) begin
            position_hi_q <= position_hi_q + offset_hi + $signed(HI_W'(position_carry_q));
          end
          if (slice_q == 2'(SLICES - 1)) begin
            state_q <= CLONE_WRAP;
          end
        end

        CLONE_WRAP: begin
          state_q <= CLONE_WRITE;
          if (borrow) begin
            position_hi_q <= position_hi_q + code_length_q;
            epoch_q <= epoch_down_q;
          end else if (carry) begin
            position_hi_q <= position_hi_q - code_length_q;
            epoch_q <= epoch_up_q;
          end else begin
            epoch_q <= source_q.code.epoch;
          end
          if (ms_step < 0) begin
            ms_q <= MS_W'(ms_step + (MS_W + 1)'(MS_IN_BIT));
          end else if (ms_step >= $signed((MS_W + 1)'(MS_IN_BIT))) begin
            ms_q <= MS_W'(ms_step - (MS_W + 1)'(MS_IN_BIT));
          end else begin
            ms_q <= MS_W'(ms_step);
          end
        end

        CLONE_WRITE: begin
          if (seq_ready_i && (read_q == READ_HAVE) && !write_out_q) begin
            write_out_q <= 1'b1;
          end
          if (finish) begin
            write_out_q <= 1'b0;
            state_q <= CLONE_IDLE;
            end_q <= 1'b1;
            status_q <= seq_rsp_i.armed ?
            '{done: 1'b1, default: 1'b0}
            :
            '{rejected: 1'b1, default: 1'b0};
            event_q.valid <= seq_rsp_i.armed;
            event_q.source <= req_q.source;
            event_q.target <= req_q.target;
            event_q.generation <= target_life.generation + 1'b1;
            event_q.freq_offset <= req_q.freq_offset;
          end
        end

        default: state_q <= CLONE_IDLE;
      endcase

      if (read_failed) begin
        state_q <= CLONE_IDLE;
        status_q <= '{aborted: 1'b1, default: 1'b0};
        end_q <= 1'b1;
      end
      if (state_q != CLONE_WAIT) begin
        latched_q <= 1'b0;
        summed_q  <= 1'b0;
      end
    end
  end

  // WRITE-BACK LATCH
  always_ff @(posedge clk_i) begin
    if (candidate) begin
      source_q  <= store.state;
      pending_q <= store.pending;
    end
  end

  // PARAM READ
  // A read still in flight when its clone ends is answered later, and that answer is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= READ_NONE;
      read_stale_q <= 1'b0;
      read_slot_q <= '0;
      param_q <= '0;
    end else begin
      unique case (read_q)
        READ_NONE: begin
          if ((state_q != CLONE_IDLE) && (state_q != CLONE_CHECK) && !abort) begin
            read_q <= READ_ASK;
            read_slot_q <= req_q.source;
          end
        end
        READ_ASK: begin
          if (seq_ready_i) begin
            read_q <= READ_OUT;
          end
        end
        READ_OUT: begin
          if (seq_rsp_i.done) begin
            read_q <= (read_stale_q || seq_rsp_i.error || (state_q == CLONE_IDLE)) ? READ_NONE
                : READ_HAVE;
            read_stale_q <= 1'b0;
            param_q <= ctx_param_t'(seq_rsp_i.rdata);
          end
        end
        default: ;
      endcase
      if (start) begin
        if ((read_q == READ_ASK) || (read_q == READ_OUT)) begin
          read_stale_q <= 1'b1;
        end else begin
          read_q <= READ_NONE;
        end
      end
    end
  end

  assign seq_req_o.valid = (read_q == READ_ASK)
      || ((state_q == CLONE_WRITE) && (read_q == READ_HAVE) && !write_out_q);
  assign seq_req_o.write = (read_q != READ_ASK);
  assign seq_req_o.slot = (read_q == READ_ASK) ? read_slot_q : req_q.target;

  // TARGET WORDS
  always_comb begin
    words_o = '0;
    words_o.param = param_q;
    words_o.param.reserved = '0;
    words_o.param.antenna = req_q.antenna;
    words_o.param.profile = req_q.profile;
    words_o.param.start_block = source_q.ctrl.next_block + 1'b1;
    words_o.carr = ctx_carr_t'(carr_q);
    words_o.rates.code_rate = source_q.rates.code_rate;
    words_o.rates.carr_rate = carr_rate_q;
    words_o.code.epoch = epoch_q;
    words_o.code.frac = position_lo_q;
    words_o.ctrl.next_block = source_q.ctrl.next_block + 1'b1;
    words_o.ctrl.chip = position_hi_q[CHIP_W-1:0];
    words_o.ctrl.ms_in_bit = ms_q;
    words_o.ctrl.first = 1'b1;
    words_o.ctrl.int_len = req_q.int_len;
    words_o.ctrl.spacing = source_q.ctrl.spacing;
    words_o.ctrl.wipe = source_q.ctrl.wipe;
    words_o.ctrl.profile = req_q.profile;
  end

  // OUTPUTS
  assign reserve_o.valid = status_q.busy;
  assign reserve_o.slot = req_q.target;
  assign status_o = status_q;
  assign event_o = event_q;
  assign end_o = end_q;

  // ASSERTIONS
  `LMK_ASSERT_HANDSHAKE(a_seq_hold, seq_req_o.valid, seq_ready_i, seq_req_o, clk_i, rst_ni)
  `LMK_ASSERT(a_one_outcome, $onehot0({status_q.busy, status_q.done, status_q.aborted,
                                       status_q.rejected}), clk_i, rst_ni)
  `LMK_ASSERT(
      a_end_outcome,
      end_q |-> (!status_q.busy && (status_q.done || status_q.aborted || status_q.rejected)),
      clk_i, rst_ni)
  `LMK_ASSERT(a_event_done, event_q.valid |-> (end_q && status_q.done), clk_i, rst_ni)
  `LMK_ASSERT(
      a_decided_before_next,
      ((latched_q || summed_q) && (state_q == CLONE_WAIT)) |-> !(store.valid && (store.slot == req_q.source)),
      clk_i, rst_ni)
  `LMK_ASSERT(a_write_after_read, (seq_req_o.valid && seq_req_o.write) |-> (read_q == READ_HAVE),
              clk_i, rst_ni)
  `LMK_ASSERT(
      a_no_wrap_after_capture,
      (state_q == CLONE_ADVANCE) |-> ((position_hi_q >= 0) && (position_hi_q < code_length_q)),
      clk_i, rst_ni)
  `LMK_ASSERT(
      a_chip_in_code,
      (state_q == CLONE_WRITE) |-> ((position_hi_q >= 0) && (position_hi_q < code_length_q)),
      clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_status_known, status_o, clk_i, rst_ni)
  `LMK_COVER(c_postponed, (state_q == CLONE_WAIT) && summed_q && postpone, clk_i, rst_ni)
  `LMK_COVER(c_borrow, (state_q == CLONE_WRAP) && borrow, clk_i, rst_ni)
  `LMK_COVER(c_carry, (state_q == CLONE_WRAP) && carry, clk_i, rst_ni)

endmodule
