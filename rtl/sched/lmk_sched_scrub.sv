// Context scrubber walking every word of every bank at a programmed interval.
module lmk_sched_scrub
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_sched_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       init_done_i,
    input  sched_cfg_t cfg_i,
    output agent_req_t agent_req_o,
    input  logic       agent_done_i
);

  `include "lmk_assert.svh"

  localparam int unsigned INTERVAL_W = $bits(cfg_i.scrub_interval);

  logic                  busy_q;
  logic [INTERVAL_W-1:0] wait_q;
  logic [CTX_ADDR_W-1:0] word_q;
  logic [  ENGINE_W-1:0] engine_q;
  logic [   PHASE_W-1:0] phase_q;
  logic                  due;

  // An interval of 0 behaves as 1
  assign due = cfg_i.scrub_enable && init_done_i && !busy_q
      && ((wait_q + 1'b1) >= cfg_i.scrub_interval);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      wait_q   <= '0;
      word_q   <= '0;
      engine_q <= '0;
      phase_q  <= '0;
    end else begin
      if (due) begin
        busy_q <= 1'b1;
      end else if (!busy_q && cfg_i.scrub_enable && (wait_q != '1)) begin
        wait_q <= wait_q + 1'b1;
      end

      // WALK
      // Word fastest, then engine, then phase, so the walk follows slot order
      if (busy_q && agent_done_i) begin
        busy_q <= 1'b0;
        wait_q <= '0;
        word_q <= word_q + 1'b1;
        if (word_q == CTX_ADDR_W'(CTX_WORDS - 1)) begin
          if (engine_q == ENGINE_W'(NUM_ENGINE - 1)) begin
            engine_q <= '0;
            phase_q  <= phase_q + 1'b1;
          end else begin
            engine_q <= engine_q + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    agent_req_o = '0;
    agent_req_o.valid = busy_q;
    agent_req_o.kind = AGENT_SCRUB;
    agent_req_o.engine = engine_q;
    agent_req_o.phase = phase_q;
    agent_req_o.word = word_q;
  end

  // ASSERTIONS
  `LMK_ASSERT_HANDSHAKE(a_scrub_hold, agent_req_o.valid, agent_done_i, agent_req_o, clk_i, rst_ni)
  `LMK_PROVE(p_engine_range, engine_q < ENGINE_W'(NUM_ENGINE), clk_i, rst_ni)
  `LMK_ASSERT(a_engine_range, engine_q < ENGINE_W'(NUM_ENGINE), clk_i, rst_ni)
  `LMK_COVER(
      c_walk_wrap,
      agent_done_i && (phase_q == PHASE_W'(NUM_PHASE - 1)) && (engine_q == ENGINE_W'(NUM_ENGINE - 1)) && (word_q == '1),
      clk_i, rst_ni)

endmodule
