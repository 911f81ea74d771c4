// Squarer, noncoherent sums, top-four list and noise floor of the search.
module lmk_acq_power
  import lmk_cfg_pkg::*;
  import lmk_acq_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,        // start of a search
    input  logic                        dump_i,         // holding registers written this cycle
    input  acq_tag_t                    tag_i,          // tag of the dumped sample
    input  logic signed [   CORR_W-1:0] head_i_i,
    input  logic signed [   CORR_W-1:0] head_q_i,
    output logic                        shift_o,
    output logic                        busy_o,         // a sweep is in the pipeline
    output acq_entry_t  [ACQ_PEAKS-1:0] peak_o,
    output logic        [         31:0] noise_sum_o,
    output logic        [         31:0] noise_count_o,
    output logic                        final_o         // pulse, the last cell of the search is in
);

  `include "lmk_assert.svh"

  localparam logic [POWER_W-1:0] POWER_MAX = '1;

  // SWEEP CONTROL
  logic                      sweep_q;
  logic        [  LAG_W-1:0] lane_q;
  logic                      first_q;
  logic                      last_q;
  logic                      final_q;
  logic        [GROUP_W-1:0] group_q;
  logic signed [  BIN_W-1:0] bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b0;
      lane_q  <= '0;
      first_q <= 1'b0;
      last_q  <= 1'b0;
      final_q <= 1'b0;
      group_q <= '0;
      bin_q   <= '0;
    end else if (clear_i) begin
      sweep_q <= 1'b0;
      lane_q  <= '0;
    end else if (dump_i) begin
      sweep_q <= 1'b1;
      lane_q  <= '0;
      first_q <= tag_i.first_period;
      last_q  <= tag_i.last_period;
      final_q <= tag_i.final_sample;
      group_q <= tag_i.group;
      bin_q   <= tag_i.bin;
    end else if (sweep_q) begin
      lane_q <= lane_q + LAG_W'(1);
      if (lane_q == LAG_W'(LAGS - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  assign shift_o = sweep_q;

  // SQUARER
  // Four stages: magnitudes, the three 10 by 10 products of each square's halves, the squares,
  // then their sum.
  localparam int unsigned HALF_W = CORR_W / 2;
  localparam int unsigned PART_W = CORR_W;

  logic                             mag_q;
  logic [  LAG_W-1:0]               mag_lane_q;
  logic [ CORR_W-1:0]               mag_i_q;
  logic [ CORR_W-1:0]               mag_q_q;
  logic                             part_q;
  logic [  LAG_W-1:0]               part_lane_q;
  logic [        1:0][  PART_W-1:0] part_high_q;  // high half squared, per rail
  logic [        1:0][  PART_W-1:0] part_cross_q;  // high half times low half
  logic [        1:0][  PART_W-1:0] part_low_q;  // low half squared
  logic                             square_q;
  logic [  LAG_W-1:0]               square_lane_q;
  logic [        1:0][SQUARE_W-1:0] square_q_value;
  logic                             power_q;
  logic [  LAG_W-1:0]               power_lane_q;
  logic [POWER_W-1:0]               power_value_q;
  logic [        1:0][SQUARE_W-1:0] square;
  logic [ SQUARE_W:0]               energy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_q <= 1'b0;
      part_q <= 1'b0;
      square_q <= 1'b0;
      power_q <= 1'b0;
    end else if (clear_i) begin
      mag_q <= 1'b0;
      part_q <= 1'b0;
      square_q <= 1'b0;
      power_q <= 1'b0;
    end else begin
      mag_q <= sweep_q;
      part_q <= mag_q;
      square_q <= part_q;
      power_q <= square_q;
    end
  end

  always_comb begin
    for (int rail = 0; rail < 2; rail++) begin
      square[rail] = (SQUARE_W'(part_high_q[rail]) << CORR_W)
                   + (SQUARE_W'(part_cross_q[rail]) << (HALF_W + 1))
                   + SQUARE_W'(part_low_q[rail]);
    end
    energy = add_energy(square_q_value[0], square_q_value[1]);
  end

  always_ff @(posedge clk_i) begin
    if (sweep_q) begin
      mag_lane_q <= lane_q;
      mag_i_q <= head_i_i[CORR_W-1] ? CORR_W'(-head_i_i) : CORR_W'(head_i_i);
      mag_q_q <= head_q_i[CORR_W-1] ? CORR_W'(-head_q_i) : CORR_W'(head_q_i);
    end
    if (mag_q) begin
      part_lane_q <= mag_lane_q;
      part_high_q[0] <= PART_W'(mag_i_q[CORR_W-1:HALF_W]) * PART_W'(mag_i_q[CORR_W-1:HALF_W]);
      part_cross_q[0] <= PART_W'(mag_i_q[CORR_W-1:HALF_W]) * PART_W'(mag_i_q[HALF_W-1:0]);
      part_low_q[0] <= PART_W'(mag_i_q[HALF_W-1:0]) * PART_W'(mag_i_q[HALF_W-1:0]);
      part_high_q[1] <= PART_W'(mag_q_q[CORR_W-1:HALF_W]) * PART_W'(mag_q_q[CORR_W-1:HALF_W]);
      part_cross_q[1] <= PART_W'(mag_q_q[CORR_W-1:HALF_W]) * PART_W'(mag_q_q[HALF_W-1:0]);
      part_low_q[1] <= PART_W'(mag_q_q[HALF_W-1:0]) * PART_W'(mag_q_q[HALF_W-1:0]);
    end
    if (part_q) begin
      square_lane_q  <= part_lane_q;
      square_q_value <= square;
    end
    if (square_q) begin
      power_lane_q  <= square_lane_q;
      power_value_q <= POWER_W'(energy >> POWER_SHIFT);
    end
  end

  // NONCOHERENT SUMS
  // The sums rotate through lag 0 once per sweep, so the squarer meets them in lag order. Each
  // keeps a saturation flag beside its value, and the saturation is applied when the cell is
  // scanned, which keeps the ring's adder free of the clamp.
  typedef struct packed {
    logic               saturated;
    logic [POWER_W-1:0] value;
  } total_t;

  total_t [ LAGS-1:0] ring_q;
  total_t             total;
  logic   [POWER_W:0] ring_sum;

  assign ring_sum = add_select(first_q ? POWER_W'(0) : ring_q[0].value, power_value_q, 1'b0);
  assign total.value = ring_sum[POWER_W-1:0];
  assign total.saturated = ring_sum[POWER_W] || (!first_q && ring_q[0].saturated);

  always_ff @(posedge clk_i) begin
    if (power_q) begin
      ring_q <= {total, ring_q[LAGS-1:1]};
    end
  end

  // CELL SCAN
  logic                    raw_q;
  logic                    raw_final_q;
  total_t                  raw_total_q;
  logic        [     15:0] raw_lag_q;
  logic signed [BIN_W-1:0] raw_bin_q;
  logic                    cell_q;
  logic                    cell_final_q;
  acq_entry_t              cell_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= 1'b0;
      raw_final_q <= 1'b0;
      cell_q <= 1'b0;
      cell_final_q <= 1'b0;
    end else if (clear_i) begin
      raw_q <= 1'b0;
      raw_final_q <= 1'b0;
      cell_q <= 1'b0;
      cell_final_q <= 1'b0;
    end else begin
      raw_q <= power_q && last_q;
      raw_final_q <= power_q && final_q && power_lane_q == LAG_W'(LAGS - 1);
      cell_q <= raw_q;
      cell_final_q <= raw_final_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (power_q && last_q) begin
      raw_total_q <= total;
      raw_lag_q   <= {group_q, power_lane_q};
      raw_bin_q   <= bin_q;
    end
    if (raw_q) begin
      cell_value_q.power <= raw_total_q.saturated ? POWER_MAX : raw_total_q.value;
      cell_value_q.lag   <= raw_lag_q;
      cell_value_q.bin   <= raw_bin_q;
    end
  end

  // TOP FOUR AND NOISE FLOOR
  // An equal power never displaces an entry, so the earlier cell keeps the place.
  acq_entry_t [ACQ_PEAKS-1:0] list_q;
  acq_entry_t [ACQ_PEAKS-1:0] list_next;
  logic       [ACQ_PEAKS-1:0] above;
  logic       [         31:0] noise_sum_q;
  logic       [         31:0] noise_count_q;
  logic       [         32:0] noise_next;
  logic                       final_out_q;

  always_comb begin
    for (int entry = 0; entry < ACQ_PEAKS; entry++) begin
      above[entry] = cell_value_q.power > list_q[entry].power;
    end
    for (int entry = 0; entry < ACQ_PEAKS; entry++) begin
      if (!above[entry]) begin
        list_next[entry] = list_q[entry];
      end else if (entry == 0 || !above[(entry+ACQ_PEAKS-1)%ACQ_PEAKS]) begin
        list_next[entry] = cell_value_q;
      end else begin
        list_next[entry] = list_q[(entry+ACQ_PEAKS-1)%ACQ_PEAKS];
      end
    end
  end

  assign noise_next = add_select(noise_sum_q, cell_value_q.power >> NOISE_SHIFT, 1'b0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
      noise_sum_q <= '0;
      noise_count_q <= '0;
      final_out_q <= 1'b0;
    end else if (clear_i) begin
      list_q <= '0;
      noise_sum_q <= '0;
      noise_count_q <= '0;
      final_out_q <= 1'b0;
    end else begin
      final_out_q <= cell_final_q;
      if (cell_q) begin
        list_q <= list_next;
        noise_sum_q <= noise_next[32] ? '1 : noise_next[31:0];
        noise_count_q <= noise_count_q + 32'd1;
      end
    end
  end

  assign peak_o = list_q;
  assign noise_sum_o = noise_sum_q;
  assign noise_count_o = noise_count_q;
  assign final_o = final_out_q;
  logic unused;

  assign unused = ^{tag_i.period_end, tag_i.pass_end};
  assign busy_o = sweep_q || mag_q || part_q || square_q || power_q || raw_q || cell_q
               || final_out_q;

  // ASSERTIONS
  `LMK_ASSERT(a_dump_after_sweep,
              dump_i |-> !sweep_q && !mag_q && !part_q && !square_q && !power_q, clk_i, rst_ni)
  logic list_sorted;

  assign list_sorted = list_q[0].power >= list_q[1].power && list_q[1].power >= list_q[2].power
                    && list_q[2].power >= list_q[3].power;

  `LMK_ASSERT(a_list_sorted, list_sorted, clk_i, rst_ni)
  `LMK_ASSERT(a_power_fits, power_q |-> !power_value_q[POWER_W-1], clk_i, rst_ni)

endmodule
