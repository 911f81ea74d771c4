// Registers of the clone, loop profiles, bit synchronization, snapshot and search.
module lmk_csr_units
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Access executed in this cycle, inside the unit range
    input  logic            write_i,
    input  logic            read_i,
    input  reg_addr_t       addr_i,
    input  reg_data_t       wdata_i,
    input  logic      [3:0] wstrb_i,
    output logic            error_o,
    output reg_data_t       rdata_o,

    // Units
    output loop_cfg_t     loop_cfg_o,
    output bsync_cfg_t    bsync_cfg_o,
    output snap_cfg_t     snap_cfg_o,
    input  snap_status_t  snap_status_i,
    output acq_cfg_t      acq_cfg_o,
    input  acq_status_t   acq_status_i,
    output clone_req_t    clone_o,
    input  clone_status_t clone_status_i
);

  `include "lmk_assert.svh"

  // TABLES
  typedef struct packed {
    reg_addr_t addr;
    reg_data_t mask;   // bits that are stored
    reg_data_t reset;
  } rw_entry_t;

  typedef enum int unsigned {
    RW_CLONE_SLOTS,
    RW_CLONE_CODE_OFFSET,
    RW_CLONE_CARR_OFFSET,
    RW_CLONE_FREQ_OFFSET,
    RW_CLONE_MODE,
    RW_BSYNC_CTRL,
    RW_BSYNC_GPS,
    RW_BSYNC_GLO,
    RW_BSYNC_MARK,
    RW_SNAP_SOURCE,
    RW_SNAP_LENGTH,
    RW_SNAP_RATE,
    RW_ACQ_SIGNAL,
    RW_ACQ_LAGS,
    RW_ACQ_BINS,
    RW_ACQ_BIN_SPACING,
    RW_ACQ_INTEGRATION,
    RW_COUNT
  } rw_reg_e;

  typedef enum int unsigned {
    LOOP_CTRL,
    LOOP_PLL_K1,
    LOOP_PLL_K2,
    LOOP_PLL_K3,
    LOOP_FLL_K1,
    LOOP_FLL_K2,
    LOOP_DLL_K1,
    LOOP_LOCK,
    LOOP_RW_COUNT
  } loop_reg_e;

  localparam reg_data_t AllBits = '1;

  function automatic reg_data_t field(input int unsigned lsb, input int unsigned width);
    return ((reg_data_t'(1) << width) - 1) << lsb;
  endfunction

  typedef rw_entry_t [RW_COUNT-1:0] rw_table_t;
  typedef rw_entry_t [LOOP_RW_COUNT-1:0] loop_table_t;

  function automatic rw_table_t rw_table();
    rw_table = '0;
    rw_table[RW_CLONE_SLOTS].addr = ADDR_CLONE_SLOTS;
    rw_table[RW_CLONE_SLOTS].mask = field(CLONE_SLOTS_SOURCE_LSB, CLONE_SLOTS_SOURCE_W) |
        field(CLONE_SLOTS_TARGET_LSB, CLONE_SLOTS_TARGET_W) |
        field(CLONE_SLOTS_ANTENNA_LSB, CLONE_SLOTS_ANTENNA_W);
    rw_table[RW_CLONE_SLOTS].reset = CLONE_SLOTS_RESET;
    rw_table[RW_CLONE_CODE_OFFSET] = '{ADDR_CLONE_CODE_OFFSET, AllBits, CLONE_CODE_OFFSET_RESET};
    rw_table[RW_CLONE_CARR_OFFSET] = '{ADDR_CLONE_CARR_OFFSET, AllBits, CLONE_CARR_OFFSET_RESET};
    rw_table[RW_CLONE_FREQ_OFFSET] = '{ADDR_CLONE_FREQ_OFFSET, AllBits, CLONE_FREQ_OFFSET_RESET};
    rw_table[RW_CLONE_MODE].addr = ADDR_CLONE_MODE;
    rw_table[RW_CLONE_MODE].mask = field(CLONE_MODE_INT_LEN_LSB, CLONE_MODE_INT_LEN_W) |
        field(CLONE_MODE_PROFILE_LSB, CLONE_MODE_PROFILE_W);
    rw_table[RW_CLONE_MODE].reset = CLONE_MODE_RESET;
    rw_table[RW_BSYNC_CTRL].addr = ADDR_BSYNC_CTRL;
    rw_table[RW_BSYNC_CTRL].mask = field(BSYNC_CTRL_AUTO_LSB, BSYNC_CTRL_AUTO_W) |
        field(BSYNC_CTRL_INT_LEN_LSB, BSYNC_CTRL_INT_LEN_W) |
        field(BSYNC_CTRL_PROFILE_LSB, BSYNC_CTRL_PROFILE_W);
    rw_table[RW_BSYNC_CTRL].reset = BSYNC_CTRL_RESET;
    rw_table[RW_BSYNC_GPS] = '{ADDR_BSYNC_GPS, AllBits, BSYNC_GPS_RESET};
    rw_table[RW_BSYNC_GLO] = '{ADDR_BSYNC_GLO, AllBits, BSYNC_GLO_RESET};
    rw_table[RW_BSYNC_MARK] = '{
        ADDR_BSYNC_MARK,
        field(BSYNC_MARK_ERRORS_LSB, BSYNC_MARK_ERRORS_W),
        BSYNC_MARK_RESET
    };
    rw_table[RW_SNAP_SOURCE].addr = ADDR_SNAP_SOURCE;
    rw_table[RW_SNAP_SOURCE].mask = field(SNAP_SOURCE_ANTENNA_LSB, SNAP_SOURCE_ANTENNA_W) | field(
        SNAP_SOURCE_BAND_LSB, SNAP_SOURCE_BAND_W) | field(SNAP_SOURCE_FDMA_LSB, SNAP_SOURCE_FDMA_W);
    rw_table[RW_SNAP_SOURCE].reset = SNAP_SOURCE_RESET;
    rw_table[RW_SNAP_LENGTH] = '{
        ADDR_SNAP_LENGTH,
        field(SNAP_LENGTH_VALUE_LSB, SNAP_LENGTH_VALUE_W),
        SNAP_LENGTH_RESET
    };
    rw_table[RW_SNAP_RATE] = '{
        ADDR_SNAP_RATE,
        field(SNAP_RATE_HALF_LSB, SNAP_RATE_HALF_W),
        SNAP_RATE_RESET
    };
    rw_table[RW_ACQ_SIGNAL].addr = ADDR_ACQ_SIGNAL;
    rw_table[RW_ACQ_SIGNAL].mask = field(ACQ_SIGNAL_PRN_LSB, ACQ_SIGNAL_PRN_W) |
        field(ACQ_SIGNAL_BAND_LSB, ACQ_SIGNAL_BAND_W);
    rw_table[RW_ACQ_SIGNAL].reset = ACQ_SIGNAL_RESET;
    rw_table[RW_ACQ_LAGS].addr = ADDR_ACQ_LAGS;
    rw_table[RW_ACQ_LAGS].mask = field(ACQ_LAGS_FIRST_LSB, ACQ_LAGS_FIRST_W) |
        field(ACQ_LAGS_COUNT_LSB, ACQ_LAGS_COUNT_W);
    rw_table[RW_ACQ_LAGS].reset = ACQ_LAGS_RESET;
    rw_table[RW_ACQ_BINS].addr = ADDR_ACQ_BINS;
    rw_table[RW_ACQ_BINS].mask = field(ACQ_BINS_FIRST_LSB, ACQ_BINS_FIRST_W) |
        field(ACQ_BINS_COUNT_LSB, ACQ_BINS_COUNT_W);
    rw_table[RW_ACQ_BINS].reset = ACQ_BINS_RESET;
    rw_table[RW_ACQ_BIN_SPACING] = '{ADDR_ACQ_BIN_SPACING, AllBits, ACQ_BIN_SPACING_RESET};
    rw_table[RW_ACQ_INTEGRATION].addr = ADDR_ACQ_INTEGRATION;
    rw_table[RW_ACQ_INTEGRATION].mask =
        field(ACQ_INTEGRATION_COHERENT_LSB, ACQ_INTEGRATION_COHERENT_W) |
        field(ACQ_INTEGRATION_NONCOHERENT_LSB, ACQ_INTEGRATION_NONCOHERENT_W);
    rw_table[RW_ACQ_INTEGRATION].reset = ACQ_INTEGRATION_RESET;
  endfunction

  // Addresses are offsets in the block of one profile
  function automatic loop_table_t loop_table();
    loop_table = '0;
    loop_table[LOOP_CTRL].addr = ADDR_LOOP_CTRL;
    loop_table[LOOP_CTRL].mask = field(LOOP_CTRL_PLL_ORDER_LSB, LOOP_CTRL_PLL_ORDER_W) | field(
        LOOP_CTRL_AMBIGUITY_LSB, LOOP_CTRL_AMBIGUITY_W) | field(LOOP_CTRL_FLL_LSB, LOOP_CTRL_FLL_W);
    loop_table[LOOP_CTRL].reset = LOOP_CTRL_RESET;
    loop_table[LOOP_PLL_K1] = '{ADDR_LOOP_PLL_K1, AllBits, LOOP_COEFF_RESET};
    loop_table[LOOP_PLL_K2] = '{ADDR_LOOP_PLL_K2, AllBits, LOOP_COEFF_RESET};
    loop_table[LOOP_PLL_K3] = '{ADDR_LOOP_PLL_K3, AllBits, LOOP_COEFF_RESET};
    loop_table[LOOP_FLL_K1] = '{ADDR_LOOP_FLL_K1, AllBits, LOOP_COEFF_RESET};
    loop_table[LOOP_FLL_K2] = '{ADDR_LOOP_FLL_K2, AllBits, LOOP_COEFF_RESET};
    loop_table[LOOP_DLL_K1] = '{ADDR_LOOP_DLL_K1, AllBits, LOOP_COEFF_RESET};
    loop_table[LOOP_LOCK] = '{ADDR_LOOP_LOCK, AllBits, LOOP_LOCK_RESET};
  endfunction

  function automatic reg_addr_t result_address(input reg_addr_t peak, input reg_addr_t offset);
    return ACQ_RESULT_BASE + peak * ACQ_RESULT_STRIDE + offset;
  endfunction

  // REGISTER FILE
  // Entries 0 to RW_COUNT - 1 are the clone, bit synchronization, snapshot and search registers,
  // then LOOP_RW_COUNT per profile.
  localparam int unsigned FileCount = RW_COUNT + NUM_PROFILE * LOOP_RW_COUNT;

  reg_data_t                                      wdata_lanes;  // disabled lanes read as zero
  logic      [  FileCount-1:0]                    file_hit;
  reg_data_t [  FileCount-1:0]                    file_merged;
  reg_data_t [  FileCount-1:0]                    file_q;
  reg_data_t                                      file_rdata;
  reg_data_t [   RW_COUNT-1:0]                    rw_q;
  reg_data_t [NUM_PROFILE-1:0][LOOP_RW_COUNT-1:0] loop_q;
  logic                                           write_refused;

  lmk_csr_file #(
      .entry_t     (rw_entry_t),
      .COUNT       (RW_COUNT),
      .ENTRIES     (rw_table()),
      .BANKS       (NUM_PROFILE),
      .BANK_COUNT  (LOOP_RW_COUNT),
      .BANK_ENTRIES(loop_table()),
      .BANK_BASE   (LOOP_PROFILE_BASE),
      .BANK_STRIDE (LOOP_PROFILE_STRIDE)
  ) u_file (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i),
      .addr_i  (addr_i),
      .wdata_i (wdata_i),
      .wstrb_i (wstrb_i),
      .refuse_i(write_refused),
      .lanes_o (wdata_lanes),
      .hit_o   (file_hit),
      .merged_o(file_merged),
      .rdata_o (file_rdata),
      .q_o     (file_q)
  );

  assign rw_q   = file_q[RW_COUNT-1:0];
  assign loop_q = file_q[FileCount-1:RW_COUNT];

  // The length limit is checked after the byte lanes are merged, and no other register needs the
  // merged contents
  logic unused_merged;

  assign unused_merged = ^file_merged;
  assign write_refused = file_hit[RW_SNAP_LENGTH]
      && (file_merged[RW_SNAP_LENGTH] > SNAP_LENGTH_MAX);

  // COMMANDS
  logic hit_clone_ctrl;
  logic hit_snap_ctrl;
  logic hit_acq_ctrl;
  logic clone_start_q;
  logic snap_start_q;
  logic acq_start_q;

  assign hit_clone_ctrl = addr_i == ADDR_CLONE_CTRL;
  assign hit_snap_ctrl  = addr_i == ADDR_SNAP_CTRL;
  assign hit_acq_ctrl   = addr_i == ADDR_ACQ_CTRL;

  // Each start leaves as a one-cycle pulse on the cycle after the write executes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clone_start_q <= 1'b0;
      snap_start_q  <= 1'b0;
      acq_start_q   <= 1'b0;
    end else begin
      clone_start_q <= write_i && hit_clone_ctrl && wdata_lanes[CLONE_CTRL_START_LSB];
      snap_start_q  <= write_i && hit_snap_ctrl && wdata_lanes[SNAP_CTRL_START_LSB];
      acq_start_q   <= write_i && hit_acq_ctrl && wdata_lanes[ACQ_CTRL_START_LSB];
    end
  end

  // READ-ONLY SOURCES
  logic      ro_hit;
  reg_data_t ro_data;

  always_comb begin
    ro_hit  = 1'b1;
    ro_data = '0;
    unique case (addr_i)
      ADDR_CLONE_STATUS: begin
        ro_data[CLONE_STATUS_BUSY_LSB]     = clone_status_i.busy;
        ro_data[CLONE_STATUS_DONE_LSB]     = clone_status_i.done;
        ro_data[CLONE_STATUS_ABORTED_LSB]  = clone_status_i.aborted;
        ro_data[CLONE_STATUS_REJECTED_LSB] = clone_status_i.rejected;
      end
      ADDR_SNAP_START_LO:   ro_data = snap_status_i.start_sample[REG_DATA_W-1:0];
      ADDR_SNAP_START_HI:   ro_data = snap_status_i.start_sample[TIME_W-1:REG_DATA_W];
      ADDR_SNAP_PHASE:      ro_data = snap_status_i.phase;
      ADDR_SNAP_STATUS: begin
        ro_data[SNAP_STATUS_BUSY_LSB]     = snap_status_i.busy;
        ro_data[SNAP_STATUS_DONE_LSB]     = snap_status_i.done;
        ro_data[SNAP_STATUS_REJECTED_LSB] = snap_status_i.rejected;
        ro_data[SNAP_STATUS_COMPLETE_LSB] = snap_status_i.complete;
      end
      ADDR_ACQ_STATUS: begin
        ro_data[ACQ_STATUS_BUSY_LSB]     = acq_status_i.busy;
        ro_data[ACQ_STATUS_DONE_LSB]     = acq_status_i.done;
        ro_data[ACQ_STATUS_REJECTED_LSB] = acq_status_i.rejected;
      end
      ADDR_ACQ_NOISE_SUM:   ro_data = acq_status_i.noise_sum;
      ADDR_ACQ_NOISE_COUNT: ro_data = acq_status_i.noise_count;
      default:              ro_hit = 1'b0;
    endcase

    for (int peak = 0; peak < ACQ_PEAKS; peak++) begin
      if (addr_i == result_address(reg_addr_t'(peak), ADDR_ACQ_RESULT_POWER)) begin
        ro_hit  = 1'b1;
        ro_data = acq_status_i.peak[peak].power;
      end
      if (addr_i == result_address(reg_addr_t'(peak), ADDR_ACQ_RESULT_CELL)) begin
        ro_hit = 1'b1;
        ro_data[ACQ_RESULT_CELL_LAG_LSB+:ACQ_RESULT_CELL_LAG_W] = acq_status_i.peak[peak].lag;
        ro_data[ACQ_RESULT_CELL_BIN_LSB+:ACQ_RESULT_CELL_BIN_W] = acq_status_i.peak[peak].bin;
      end
    end
  end

  // READ DATA AND RESPONSE
  logic rw_any_hit;
  logic wo_hit;

  assign rw_any_hit = |file_hit;
  assign wo_hit     = hit_clone_ctrl || hit_snap_ctrl || hit_acq_ctrl;

  // Commands read as 0
  assign rdata_o    = ro_data | file_rdata;

  always_comb begin
    if (write_i) begin
      error_o = !(rw_any_hit || wo_hit) || write_refused;
    end else begin
      error_o = !(rw_any_hit || wo_hit || ro_hit);
    end
  end

  // CONFIGURATION OUTPUTS
  always_comb begin
    clone_o.start = clone_start_q;
    clone_o.source = rw_q[RW_CLONE_SLOTS][CLONE_SLOTS_SOURCE_LSB+:CLONE_SLOTS_SOURCE_W];
    clone_o.target = rw_q[RW_CLONE_SLOTS][CLONE_SLOTS_TARGET_LSB+:CLONE_SLOTS_TARGET_W];
    clone_o.antenna = rw_q[RW_CLONE_SLOTS][CLONE_SLOTS_ANTENNA_LSB+:CLONE_SLOTS_ANTENNA_W];
    clone_o.code_offset = rw_q[RW_CLONE_CODE_OFFSET];
    clone_o.carr_offset = rw_q[RW_CLONE_CARR_OFFSET];
    clone_o.freq_offset = rw_q[RW_CLONE_FREQ_OFFSET];
    clone_o.int_len = rw_q[RW_CLONE_MODE][CLONE_MODE_INT_LEN_LSB+:CLONE_MODE_INT_LEN_W];
    clone_o.profile = rw_q[RW_CLONE_MODE][CLONE_MODE_PROFILE_LSB+:CLONE_MODE_PROFILE_W];

    for (int profile = 0; profile < NUM_PROFILE; profile++) begin
      loop_cfg_o.profile[profile].pll_order =
          loop_q[profile][LOOP_CTRL][LOOP_CTRL_PLL_ORDER_LSB+:LOOP_CTRL_PLL_ORDER_W];
      loop_cfg_o.profile[profile].ambiguity = loop_q[profile][LOOP_CTRL][LOOP_CTRL_AMBIGUITY_LSB];
      loop_cfg_o.profile[profile].fll = loop_q[profile][LOOP_CTRL][LOOP_CTRL_FLL_LSB];
      loop_cfg_o.profile[profile].pll_k[0] = loop_q[profile][LOOP_PLL_K1];
      loop_cfg_o.profile[profile].pll_k[1] = loop_q[profile][LOOP_PLL_K2];
      loop_cfg_o.profile[profile].pll_k[2] = loop_q[profile][LOOP_PLL_K3];
      loop_cfg_o.profile[profile].fll_k[0] = loop_q[profile][LOOP_FLL_K1];
      loop_cfg_o.profile[profile].fll_k[1] = loop_q[profile][LOOP_FLL_K2];
      loop_cfg_o.profile[profile].dll_k = loop_q[profile][LOOP_DLL_K1];
      loop_cfg_o.profile[profile].lock_threshold =
          loop_q[profile][LOOP_LOCK][LOOP_LOCK_THRESHOLD_LSB+:LOOP_LOCK_THRESHOLD_W];
      loop_cfg_o.profile[profile].loss_time =
          loop_q[profile][LOOP_LOCK][LOOP_LOCK_LOSS_TIME_LSB+:LOOP_LOCK_LOSS_TIME_W];
    end

    bsync_cfg_o.auto_align = rw_q[RW_BSYNC_CTRL][BSYNC_CTRL_AUTO_LSB];
    bsync_cfg_o.int_len = rw_q[RW_BSYNC_CTRL][BSYNC_CTRL_INT_LEN_LSB+:BSYNC_CTRL_INT_LEN_W];
    bsync_cfg_o.profile = rw_q[RW_BSYNC_CTRL][BSYNC_CTRL_PROFILE_LSB+:BSYNC_CTRL_PROFILE_W];
    bsync_cfg_o.gps_threshold = rw_q[RW_BSYNC_GPS][BSYNC_THRESHOLD_LSB+:BSYNC_THRESHOLD_W];
    bsync_cfg_o.gps_margin = rw_q[RW_BSYNC_GPS][BSYNC_MARGIN_LSB+:BSYNC_MARGIN_W];
    bsync_cfg_o.glo_threshold = rw_q[RW_BSYNC_GLO][BSYNC_THRESHOLD_LSB+:BSYNC_THRESHOLD_W];
    bsync_cfg_o.glo_margin = rw_q[RW_BSYNC_GLO][BSYNC_MARGIN_LSB+:BSYNC_MARGIN_W];
    bsync_cfg_o.mark_errors = rw_q[RW_BSYNC_MARK][BSYNC_MARK_ERRORS_LSB+:BSYNC_MARK_ERRORS_W];

    snap_cfg_o.start = snap_start_q;
    snap_cfg_o.antenna = rw_q[RW_SNAP_SOURCE][SNAP_SOURCE_ANTENNA_LSB+:SNAP_SOURCE_ANTENNA_W];
    snap_cfg_o.band = band_e'(rw_q[RW_SNAP_SOURCE][SNAP_SOURCE_BAND_LSB]);
    snap_cfg_o.fdma = rw_q[RW_SNAP_SOURCE][SNAP_SOURCE_FDMA_LSB+:SNAP_SOURCE_FDMA_W];
    snap_cfg_o.length = rw_q[RW_SNAP_LENGTH][SNAP_LENGTH_VALUE_LSB+:SNAP_LENGTH_VALUE_W];
    snap_cfg_o.half = rw_q[RW_SNAP_RATE][SNAP_RATE_HALF_LSB];

    acq_cfg_o.start = acq_start_q;
    acq_cfg_o.prn = rw_q[RW_ACQ_SIGNAL][ACQ_SIGNAL_PRN_LSB+:ACQ_SIGNAL_PRN_W];
    acq_cfg_o.band = band_e'(rw_q[RW_ACQ_SIGNAL][ACQ_SIGNAL_BAND_LSB]);
    acq_cfg_o.lag_first = rw_q[RW_ACQ_LAGS][ACQ_LAGS_FIRST_LSB+:ACQ_LAGS_FIRST_W];
    acq_cfg_o.lag_count = rw_q[RW_ACQ_LAGS][ACQ_LAGS_COUNT_LSB+:ACQ_LAGS_COUNT_W];
    acq_cfg_o.bin_first = rw_q[RW_ACQ_BINS][ACQ_BINS_FIRST_LSB+:ACQ_BINS_FIRST_W];
    acq_cfg_o.bin_count = rw_q[RW_ACQ_BINS][ACQ_BINS_COUNT_LSB+:ACQ_BINS_COUNT_W];
    acq_cfg_o.bin_spacing = rw_q[RW_ACQ_BIN_SPACING];
    acq_cfg_o.coherent =
        rw_q[RW_ACQ_INTEGRATION][ACQ_INTEGRATION_COHERENT_LSB+:ACQ_INTEGRATION_COHERENT_W];
    acq_cfg_o.noncoherent =
        rw_q[RW_ACQ_INTEGRATION][ACQ_INTEGRATION_NONCOHERENT_LSB+:ACQ_INTEGRATION_NONCOHERENT_W];
  end

  // BUNDLE WIDTHS
  // A field added to a bundle must get a register here, so a width that differs from the fields
  // mapped above stops elaboration.
  localparam int unsigned CloneBits = 1 + 2 * SLOT_W + ANT_W + 3 * 32 + LEN_W + PROFILE_W;
  localparam int unsigned ProfileBits = 2 + 1 + 1 + 3 * 32 + 2 * 32 + 32 + 16 + 16;
  localparam int unsigned BsyncBits = 1 + LEN_W + PROFILE_W + 4 * 16 + 5;
  localparam int unsigned SnapBits = 1 + ANT_W + 1 + FDMA_W + SNAP_LENGTH_VALUE_W + 1;
  localparam int unsigned SnapStatusBits = 4 + TIME_W + 32;
  localparam int unsigned AcqBits = 1 + PRN_W + 1 + 8 + 8 + 16 + 8 + 32 + 4 + 8;
  localparam int unsigned AcqStatusBits = 3 + ACQ_PEAKS * (32 + 16 + 8) + 2 * 32;
  localparam int unsigned CloneStatusBits = 4;

  localparam bit CloneMatch = $bits(clone_req_t) == CloneBits;
  localparam bit ProfileMatch = $bits(loop_profile_t) == ProfileBits;
  localparam bit BsyncMatch = $bits(bsync_cfg_t) == BsyncBits;
  localparam bit SnapMatch = $bits(snap_cfg_t) == SnapBits;
  localparam bit SnapStatusMatch = $bits(snap_status_t) == SnapStatusBits;
  localparam bit AcqMatch = $bits(acq_cfg_t) == AcqBits;
  localparam bit AcqStatusMatch = $bits(acq_status_t) == AcqStatusBits;
  localparam bit CloneStatusMatch = $bits(clone_status_t) == CloneStatusBits;
  localparam bit WidthsMatch = CloneMatch && ProfileMatch && BsyncMatch && SnapMatch
      && SnapStatusMatch && AcqMatch && AcqStatusMatch && CloneStatusMatch;

  if (!WidthsMatch) begin : g_unmapped_field
    $error("a configuration or status bundle has a field without a register");
  end

  // ASSERTIONS
  `LMK_ASSERT(a_one_access, !(write_i && read_i), clk_i, rst_ni)
  `LMK_ASSERT(a_one_hit, $onehot0({file_hit, hit_clone_ctrl, hit_snap_ctrl, hit_acq_ctrl, ro_hit}),
              clk_i, rst_ni)
  `LMK_ASSERT(a_snap_length_max, rw_q[RW_SNAP_LENGTH] <= SNAP_LENGTH_MAX, clk_i, rst_ni)
  `LMK_ASSERT(a_start_pulse, !(clone_o.start && $past(clone_o.start)) && !(snap_cfg_o.start && $past
              (snap_cfg_o.start)) && !(acq_cfg_o.start && $past(acq_cfg_o.start)), clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_rdata_known, (read_i ? rdata_o : '0), clk_i, rst_ni)
  `LMK_COVER(c_length_refused, write_i && write_refused, clk_i, rst_ni)
  `LMK_COVER(
      c_start_while_busy,
      (acq_cfg_o.start && acq_status_i.busy) || (snap_cfg_o.start && snap_status_i.busy) || (clone_o.start && clone_status_i.busy),
      clk_i, rst_ni)

endmodule
