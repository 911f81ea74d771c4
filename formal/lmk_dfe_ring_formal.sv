// Sample ring of one band replayed under the scheduler's round timing.
module lmk_dfe_ring_formal
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_sched_pkg::*;
#(
    parameter int unsigned BAND = 1,  // band_e
    localparam int unsigned PERIOD = (BAND == 1) ? 2 : 4,  // cycles between band samples, at least
    localparam int unsigned INDEX_W = BLOCK_W + $clog2(BLOCK_LEN)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               glo_done_i,
    input logic               valid_i,
    input iq_t                sample_i,
    input logic [INDEX_W-1:0] watch_i
);

  `include "lmk_assert.svh"

  // UNIT
  // A GLONASS ring starts the rounds with its done pulse, as the ring of antenna 0 does. A GPS ring
  // is checked under rounds started at any time, which covers every GLONASS ring beside it.
  sched_time_t time_now;
  ring_bus_t   bus;
  logic        done;
  logic [BLOCK_W-1:0] newest;

  lmk_dfe_ring u_ring (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .sample_i(sample_i),
      .time_i  (time_now),
      .bus_o   (bus),
      .done_o  (done),
      .newest_o(newest)
  );

  lmk_sched_seq u_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .glo_done_i ((BAND == 1) ? done : glo_done_i),
      .time_o     (time_now),
      .bank_ctl_o (),
      .copy_o     (),
      .init_done_o(),
      .overrun_o  ()
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ASSUMPTIONS
  // A band sample takes two input samples for GLONASS and four for GPS, so band samples are at
  // least PERIOD cycles apart even with the strobe high in every cycle. The watched sample number
  // is held.
  localparam int unsigned GAP_W = $clog2(PERIOD);

  logic [  GAP_W-1:0] gap_q;  // cycles since the last band sample, saturating
  logic [INDEX_W-1:0] watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= GAP_W'(PERIOD - 1);
    end else if (valid_i) begin
      gap_q <= '0;
    end else if (gap_q != GAP_W'(PERIOD - 1)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!valid_i || (gap_q == GAP_W'(PERIOD - 1)));
      assume (watch_i == watch_q);
    end
  end

  // CHECKS
  lmk_dfe_ring_check u_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .sample_i(sample_i),
      .time_i  (time_now),
      .bus_i   (bus),
      .done_i  (done),
      .newest_i(newest),
      .watch_i (watch_i)
  );

  // INDUCTION LEMMAS
  // The ring's counters against the model's, the watched sample in the ring and in the read-ahead
  // registers, and the bound on samples written since the round started, which keeps the writes
  // off the replayed block. distance is the number of samples written after the watched one.
  localparam int unsigned POS_W = $clog2(BLOCK_LEN);
  localparam int unsigned RING_W = $clog2(RING_DEPTH);
  localparam int unsigned ROUND_W = PHASE_W + CYCLE_W;

  logic [INDEX_W-1:0] distance;
  logic               in_ring;
  logic               held;
  logic [8:0]         total_q;  // samples since reset, saturating
  logic [INDEX_W-1:0] distance_q;
  logic [BLOCK_W-1:0] read_block_q;
  logic [ PAIR_W-1:0] read_pair_q;
  logic [BLOCK_W-1:0] start_block_q;
  logic [INDEX_W-1:0] ahead;
  logic [ROUND_W-1:0] round;

  assign distance = u_check.count_q - watch_i;
  assign in_ring  = (distance != '0) && (distance <= INDEX_W'(RING_DEPTH * BLOCK_LEN));
  assign held     = u_check.seen_q && in_ring;
  assign round    = u_seq.round_q;
  assign ahead    = u_check.count_q - {u_ring.round_block_q + 1'b1, POS_W'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
    end else if (valid_i && (total_q != '1)) begin
      total_q <= total_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    distance_q    <= distance;
    read_block_q  <= u_ring.current_block;
    read_pair_q   <= u_ring.next_pair;
    start_block_q <= u_ring.newest_d;
  end

  logic read_held;
  logic [1:0] next_ok;
  logic [1:0] start_ok;

  assign read_held = u_check.seen_q && (distance_q != '0) && (distance_q < INDEX_W'(RING_DEPTH * BLOCK_LEN));

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      next_ok[lane]  = !read_held || ({read_block_q, read_pair_q, 1'(lane)} != watch_i)
                    || (u_ring.next_pair_q[lane] == u_check.watched_q);
      start_ok[lane] = !read_held || ({start_block_q, PAIR_W'(0), 1'(lane)} != watch_i)
                    || (u_ring.start_pair_q[lane] == u_check.watched_q);
    end
  end

  `LMK_PROVE(p_lemma_write, {u_ring.write_block_q, u_ring.write_pos_q} == u_check.count_q, clk_i,
             rst_ni)
  `LMK_PROVE(p_lemma_has, u_ring.has_block_q == u_check.has_block_q, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_newest, u_check.has_block_q ? (u_check.newest_q + 1'b1
             == u_check.count_q[INDEX_W-1:POS_W]) : ((u_check.count_q[INDEX_W-1:POS_W] == '0)
             && (u_check.newest_q == '1)), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_round_block, {u_ring.round_block_q, u_ring.round_has_q} == {
             u_check.round_block_q, u_check.round_has_q}, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_total, (total_q == '1) || (u_check.count_q == INDEX_W'(total_q)), clk_i,
             rst_ni)
  `LMK_PROVE(p_lemma_has_total, !u_check.has_block_q || (total_q >= 9'(BLOCK_LEN)), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_round_written, !u_ring.round_has_q || (total_q == '1)
             || ({1'b0, u_ring.round_block_q, POS_W'(0)} + (INDEX_W + 1)'(BLOCK_LEN)
             <= {1'b0, u_check.count_q}), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_seen, !in_ring || u_check.seen_q
             || ((total_q != '1) && (distance > INDEX_W'(total_q))), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_ring, !held || (u_check.seen_q
             && (u_ring.ring_q[watch_i[POS_W+RING_W-1:POS_W]][watch_i[POS_W-1:0]]
             == u_check.watched_q)), clk_i, rst_ni)
  `LMK_PROVE(p_lemma_next, next_ok == 2'b11, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_start, start_ok == 2'b11, clk_i, rst_ni)
  `LMK_PROVE(p_lemma_ahead, !u_seq.active_q || (round == '0) || !u_ring.round_has_q
             || (ahead <= INDEX_W'(BLOCK_LEN - 1)
             + ((INDEX_W'(round) + INDEX_W'(PERIOD - 1) - INDEX_W'(gap_q)) / INDEX_W'(PERIOD))),
             clk_i, rst_ni)
  `LMK_PROVE(p_lemma_running, !u_seq.active_q || u_seq.started_q, clk_i, rst_ni)

endmodule
