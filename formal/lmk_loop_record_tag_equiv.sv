// Generation tags of the aiding record against a copy that leaves reset with every bit set.
module lmk_loop_record_tag_equiv
  import lmk_pkg::*;
  import lmk_loop_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                copy_i,
    input logic [   SLOT_W-1:0]                core_addr_i,
    input logic                                take_i,
    input logic [   SLOT_W-1:0]                take_slot_i,
    input logic [AID_GEN_W-1:0]                take_generation_i,
    input logic [ NUM_SLOT-1:0][AID_GEN_W-1:0] aid_gen_i,
    input logic [ NUM_SLOT-1:0]                written_i,
    input logic [ NUM_SLOT-1:0][AID_GEN_W-1:0] tag_gen_i,
    input logic [   SLOT_W-1:0]                window_slot_i,
    input logic                                window_valid_i
);

  // The first cycle is in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // MUTATED TAGS
  // The copy takes every write of the design's tags, so it differs only where reset left it.
  logic [NUM_SLOT-1:0][AID_GEN_W-1:0] shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '1;
    end else begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        if (copy_i && (core_addr_i == SLOT_W'(slot))) begin
          shadow_q[slot] <= aid_gen_i[slot];
        end else if (take_i && (take_slot_i == SLOT_W'(slot))) begin
          shadow_q[slot] <= take_generation_i;
        end
      end
    end
  end

  // READS
  // The design reads a tag only beside its written flag, in the record's validity and in the
  // window, so each read must give the same result with the copy.
  logic [NUM_SLOT-1:0] valid;
  logic [NUM_SLOT-1:0] shadow_valid;
  logic                shadow_window_valid;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      valid[slot]        = written_i[slot] && (tag_gen_i[slot] == aid_gen_i[slot]);
      shadow_valid[slot] = written_i[slot] && (shadow_q[slot] == aid_gen_i[slot]);
    end
    shadow_window_valid = 1'b0;
    if (window_slot_i < SLOT_W'(NUM_SLOT)) begin
      shadow_window_valid = shadow_valid[window_slot_i];
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_valid: assert (shadow_valid == valid);
      p_window: assert (shadow_window_valid == window_valid_i);
    end
  end

  // LEMMA
  // Every write that sets a written flag also writes the tag, so a written tag equals the copy.
  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_slot
    always_comb begin
      if (rst_ni) begin
        l_tag: assert (!written_i[slot] || (shadow_q[slot] == tag_gen_i[slot]));
      end
    end
  end

endmodule

module lmk_loop_record_tag_bind;
  bind lmk_loop_record lmk_loop_record_tag_equiv u_tag_equiv (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .copy_i           (copy_i),
      .core_addr_i      (core_addr_i),
      .take_i           (take),
      .take_slot_i      (aid_wr_i.msg.slot),
      .take_generation_i(aid_wr_i.msg.generation),
      .aid_gen_i        (aid_gen_i),
      .written_i        (written_q),
      .tag_gen_i        (tag_gen_q),
      .window_slot_i    (window_slot_i),
      .window_valid_i   (window_valid_o)
  );
endmodule
