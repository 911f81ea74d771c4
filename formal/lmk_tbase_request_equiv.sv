// The timebase's requested-TIC test against a copy of its sample register with the reset value all ones.
module lmk_tbase_request_equiv
  import lmk_pkg::*;
#(
    parameter int unsigned NEXT_W = 62
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              strobe_i,
    input logic              tic_request_i,
    input logic [TIME_W-1:0] count_i,
    input logic [NEXT_W-1:0] request_next_i,
    input logic              request_pending_i,
    input logic [TIME_W-1:0] request_sample_i,
    input logic              request_due_i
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

  // MUTATED REGISTER
  logic [TIME_W-1:0] sample_q;
  logic              mutant_due;

  assign mutant_due = request_pending_i && strobe_i && (count_i == sample_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '1;
    end else if (!mutant_due && tic_request_i && !request_pending_i) begin
      sample_q <= {request_next_i, 2'b00};
    end
  end

  // The register's only use is the requested-TIC test, so an equal test gives equal outputs.
  always_comb begin
    if (rst_ni) begin
      p_due: assert (request_due_i == mutant_due);
      l_sample: assert (!request_pending_i || (sample_q == request_sample_i));
    end
  end

endmodule

module lmk_tbase_request_bind;
  bind lmk_tbase lmk_tbase_request_equiv #(
      .NEXT_W(QUAD_W + HALF_W)
  ) u_request_equiv (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .strobe_i         (strobe_i),
      .tic_request_i    (cfg_i.tic_request),
      .count_i          (count_q),
      .request_next_i   (request_next_q),
      .request_pending_i(request_pending_q),
      .request_sample_i (request_sample_q),
      .request_due_i    (request_due)
  );
endmodule
