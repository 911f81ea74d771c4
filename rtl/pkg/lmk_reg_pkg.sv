// Register map: byte addresses, field positions and reset values.
package lmk_reg_pkg;

  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;

  typedef logic [REG_ADDR_W-1:0] reg_addr_t;
  typedef logic [REG_DATA_W-1:0] reg_data_t;

  // GLOBAL
  localparam reg_addr_t ADDR_ID = 16'h0000;
  localparam reg_data_t ID_VALUE = 32'h4C4D4B31;
  localparam reg_addr_t ADDR_VERSION = 16'h0004;
  localparam reg_data_t VERSION_VALUE = 32'h00010000;

  localparam reg_addr_t ADDR_FE_CTRL = 16'h0008;
  localparam int unsigned FE_CTRL_ANT_ENABLE_LSB = 0;
  localparam int unsigned FE_CTRL_ANT_ENABLE_W = 4;
  localparam int unsigned FE_CTRL_MASTER_LSB = 4;
  localparam int unsigned FE_CTRL_MASTER_W = 2;
  localparam reg_data_t FE_CTRL_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_STATUS = 16'h000C;
  localparam int unsigned STATUS_INIT_DONE_LSB = 0;
  localparam int unsigned STATUS_INIT_DONE_W = 1;
  localparam int unsigned STATUS_REC_STOPPED_LSB = 1;
  localparam int unsigned STATUS_REC_STOPPED_W = 1;
  localparam int unsigned STATUS_REC_IDLE_LSB = 2;
  localparam int unsigned STATUS_REC_IDLE_W = 1;

  // INTERRUPTS
  localparam reg_addr_t ADDR_IRQ_STATUS = 16'h0010;
  localparam reg_addr_t ADDR_IRQ_ENABLE = 16'h0014;
  localparam reg_data_t IRQ_ENABLE_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_IRQ_LINES = 16'h0018;
  localparam int unsigned IRQ_LINES_LINE_LSB = 0;
  localparam int unsigned IRQ_LINES_LINE_W = 4;

  // Bit positions shared by IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_REC_LSB = 0;
  localparam int unsigned IRQ_REC_W = 1;
  localparam int unsigned IRQ_TIC_LSB = 1;
  localparam int unsigned IRQ_TIC_W = 1;
  localparam int unsigned IRQ_EVENT_LSB = 2;
  localparam int unsigned IRQ_EVENT_W = 1;
  localparam int unsigned IRQ_SEARCH_LSB = 3;
  localparam int unsigned IRQ_SEARCH_W = 1;
  localparam int unsigned IRQ_LATE_LSB = 4;
  localparam int unsigned IRQ_LATE_W = 1;
  localparam int unsigned IRQ_SLOT_STOP_LSB = 5;
  localparam int unsigned IRQ_SLOT_STOP_W = 1;
  localparam int unsigned IRQ_LOCK_LSB = 6;
  localparam int unsigned IRQ_LOCK_W = 1;
  localparam int unsigned IRQ_STROBE_LSB = 8;
  localparam int unsigned IRQ_STROBE_W = 1;
  localparam int unsigned IRQ_OVERRUN_LSB = 9;
  localparam int unsigned IRQ_OVERRUN_W = 1;
  localparam int unsigned IRQ_CTX_ERROR_LSB = 10;
  localparam int unsigned IRQ_CTX_ERROR_W = 1;
  localparam int unsigned IRQ_AXI_ERROR_LSB = 11;
  localparam int unsigned IRQ_AXI_ERROR_W = 1;
  localparam int unsigned IRQ_REC_DROP_LSB = 12;
  localparam int unsigned IRQ_REC_DROP_W = 1;
  localparam int unsigned IRQ_TIC_SKIP_LSB = 13;
  localparam int unsigned IRQ_TIC_SKIP_W = 1;
  localparam int unsigned IRQ_EVENT_MISS_LSB = 14;
  localparam int unsigned IRQ_EVENT_MISS_W = 1;
  localparam int unsigned IRQ_SNAP_LSB = 15;
  localparam int unsigned IRQ_SNAP_W = 1;
  localparam int unsigned IRQ_CLONE_LSB = 16;
  localparam int unsigned IRQ_CLONE_W = 1;
  localparam int unsigned IRQ_SYNC_LSB = 17;
  localparam int unsigned IRQ_SYNC_W = 1;
  localparam int unsigned IRQ_NOTCH_LSB = 18;
  localparam int unsigned IRQ_NOTCH_W = 1;
  localparam int unsigned IRQ_AID_STALE_LSB = 19;
  localparam int unsigned IRQ_AID_STALE_W = 1;
  localparam int unsigned IRQ_SOURCES = 20;

  // Status bits that drive each line
  localparam reg_data_t IRQ_VALID_BITS = 32'h000FFF7F;
  localparam reg_data_t IRQ_LINE0_BITS = 32'h00000001;
  localparam reg_data_t IRQ_LINE1_BITS = 32'h0000800E;
  localparam reg_data_t IRQ_LINE2_BITS = 32'h000F0070;
  localparam reg_data_t IRQ_LINE3_BITS = 32'h00007F00;

  localparam reg_addr_t ADDR_STROBE_ERR = 16'h0020;
  localparam int unsigned STROBE_ERR_ANT_LSB = 0;
  localparam int unsigned STROBE_ERR_ANT_W = 4;

  // ERROR COUNTERS
  localparam reg_addr_t ADDR_CTX_CORRECTED = 16'h0040;
  localparam reg_addr_t ADDR_CTX_UNCORRECTED = 16'h0044;
  localparam reg_addr_t ADDR_LATE_UPDATES = 16'h0048;
  localparam reg_addr_t ADDR_RING_OVERRUNS = 16'h004C;
  localparam int unsigned COUNTER_VALUE_LSB = 0;
  localparam int unsigned COUNTER_VALUE_W = 16;

  // DIGITAL FRONT ENDS
  localparam reg_addr_t DFE_BASE = 16'h0100;
  localparam reg_addr_t DFE_STRIDE = 16'h0040;
  localparam int unsigned DFE_COUNT = 4;

  localparam reg_addr_t ADDR_DFE_DC_CTRL = 16'h0000;
  localparam int unsigned DFE_DC_CTRL_SHIFT_LSB = 0;
  localparam int unsigned DFE_DC_CTRL_SHIFT_W = 4;
  localparam reg_data_t DFE_DC_CTRL_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_DFE_GPS_FCW = 16'h0004;
  localparam reg_data_t DFE_GPS_FCW_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_DFE_GLO_FCW = 16'h0008;
  localparam reg_data_t DFE_GLO_FCW_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_DFE_REQ_SHIFT = 16'h000C;
  localparam int unsigned DFE_REQ_SHIFT_GPS_LSB = 0;
  localparam int unsigned DFE_REQ_SHIFT_GPS_W = 4;
  localparam int unsigned DFE_REQ_SHIFT_GLO_LSB = 4;
  localparam int unsigned DFE_REQ_SHIFT_GLO_W = 4;
  localparam reg_data_t DFE_REQ_SHIFT_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_DFE_AGC_CTRL = 16'h0010;
  localparam int unsigned DFE_AGC_CTRL_MANUAL_LSB = 0;
  localparam int unsigned DFE_AGC_CTRL_MANUAL_W = 1;
  localparam int unsigned DFE_AGC_CTRL_GAIN_LSB = 8;
  localparam int unsigned DFE_AGC_CTRL_GAIN_W = 6;
  localparam int unsigned DFE_AGC_CTRL_WINDOW_LSB = 16;
  localparam int unsigned DFE_AGC_CTRL_WINDOW_W = 4;
  localparam reg_data_t DFE_AGC_CTRL_RESET = 32'h00082001;

  localparam reg_addr_t ADDR_DFE_AGC_LIMITS = 16'h0014;
  localparam int unsigned DFE_AGC_LIMITS_MIN_LSB = 0;
  localparam int unsigned DFE_AGC_LIMITS_MIN_W = 6;
  localparam int unsigned DFE_AGC_LIMITS_MAX_LSB = 8;
  localparam int unsigned DFE_AGC_LIMITS_MAX_W = 6;
  localparam reg_data_t DFE_AGC_LIMITS_RESET = 32'h00003F00;

  localparam reg_addr_t ADDR_DFE_AGC_TARGET = 16'h0018;
  localparam int unsigned DFE_AGC_TARGET_VALUE_LSB = 0;
  localparam int unsigned DFE_AGC_TARGET_VALUE_W = 18;
  localparam reg_data_t DFE_AGC_TARGET_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_DFE_AGC_DEADBAND = 16'h001C;
  localparam int unsigned DFE_AGC_DEADBAND_VALUE_LSB = 0;
  localparam int unsigned DFE_AGC_DEADBAND_VALUE_W = 18;
  localparam reg_data_t DFE_AGC_DEADBAND_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_DFE_HIST0 = 16'h0020;
  localparam reg_addr_t ADDR_DFE_HIST1 = 16'h0024;
  localparam reg_addr_t ADDR_DFE_HIST2 = 16'h0028;
  localparam reg_addr_t ADDR_DFE_HIST3 = 16'h002C;
  localparam int unsigned DFE_HIST_COUNT_LSB = 0;
  localparam int unsigned DFE_HIST_COUNT_W = 18;

  localparam reg_addr_t ADDR_DFE_GAIN = 16'h0030;
  localparam int unsigned DFE_GAIN_VALUE_LSB = 0;
  localparam int unsigned DFE_GAIN_VALUE_W = 6;

  // SCHEDULER
  localparam reg_addr_t ADDR_GPS_BLOCK = 16'h0200;
  localparam reg_addr_t ADDR_GLO_BLOCK = 16'h0204;
  localparam int unsigned BLOCK_INDEX_LSB = 0;
  localparam int unsigned BLOCK_INDEX_W = 16;

  localparam reg_addr_t ADDR_SCRUB_CTRL = 16'h0208;
  localparam int unsigned SCRUB_CTRL_ENABLE_LSB = 0;
  localparam int unsigned SCRUB_CTRL_ENABLE_W = 1;
  localparam int unsigned SCRUB_CTRL_INTERVAL_LSB = 16;
  localparam int unsigned SCRUB_CTRL_INTERVAL_W = 16;
  localparam reg_data_t SCRUB_CTRL_RESET = 32'h01000001;

  // STAGING
  localparam reg_addr_t ADDR_RATE_CARR = 16'h0240;
  localparam reg_data_t RATE_CARR_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_RATE_CODE = 16'h0244;
  localparam reg_data_t RATE_CODE_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_RATE_STEPS = 16'h0248;
  localparam int unsigned RATE_STEPS_CARR_LSB = 0;
  localparam int unsigned RATE_STEPS_CARR_W = 16;
  localparam int unsigned RATE_STEPS_CODE_LSB = 16;
  localparam int unsigned RATE_STEPS_CODE_W = 16;
  localparam reg_data_t RATE_STEPS_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_RATE_TARGET = 16'h024C;
  localparam reg_data_t RATE_TARGET_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_MODE_FIELDS = 16'h0250;
  localparam int unsigned MODE_FIELDS_PROFILE_LSB = 0;
  localparam int unsigned MODE_FIELDS_PROFILE_W = 3;
  localparam int unsigned MODE_FIELDS_WIPE_LSB = 3;
  localparam int unsigned MODE_FIELDS_WIPE_W = 1;
  localparam int unsigned MODE_FIELDS_PARTIAL_LSB = 4;
  localparam int unsigned MODE_FIELDS_PARTIAL_W = 5;
  localparam int unsigned MODE_FIELDS_SPACING_LSB = 9;
  localparam int unsigned MODE_FIELDS_SPACING_W = 3;
  localparam int unsigned MODE_FIELDS_INT_LEN_LSB = 12;
  localparam int unsigned MODE_FIELDS_INT_LEN_W = 5;
  localparam int unsigned MODE_FIELDS_MS_IN_BIT_LSB = 17;
  localparam int unsigned MODE_FIELDS_MS_IN_BIT_W = 5;
  localparam int unsigned MODE_FIELDS_ALIGN_LSB = 22;
  localparam int unsigned MODE_FIELDS_ALIGN_W = 1;
  localparam reg_data_t MODE_FIELDS_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_MODE_TARGET = 16'h0254;
  localparam reg_data_t MODE_TARGET_RESET = 32'h00000000;

  // TIMEBASE
  localparam reg_addr_t ADDR_SAMPLE_LO = 16'h0300;
  localparam reg_addr_t ADDR_SAMPLE_HI = 16'h0304;

  localparam reg_addr_t ADDR_TIC_CTRL = 16'h0308;
  localparam int unsigned TIC_CTRL_PERIODIC_LSB = 0;
  localparam int unsigned TIC_CTRL_PERIODIC_W = 1;
  localparam int unsigned TIC_CTRL_REQUEST_LSB = 1;
  localparam int unsigned TIC_CTRL_REQUEST_W = 1;
  localparam reg_data_t TIC_CTRL_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_TIC_PERIOD = 16'h030C;
  localparam reg_data_t TIC_PERIOD_RESET = 32'h00009C40;
  localparam reg_data_t TIC_PERIOD_MIN = 32'h00009C40;
  localparam reg_addr_t ADDR_TIC_FIRST_LO = 16'h0310;
  localparam reg_data_t TIC_FIRST_LO_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_TIC_FIRST_HI = 16'h0314;
  localparam reg_data_t TIC_FIRST_HI_RESET = 32'h00000000;
  localparam int unsigned TIC_ALIGN_W = 2;  // low bits of TIC_PERIOD and TIC_FIRST_LO read 0

  localparam reg_addr_t ADDR_TIC_NUMBER = 16'h0318;
  localparam int unsigned TIC_NUMBER_VALUE_LSB = 0;
  localparam int unsigned TIC_NUMBER_VALUE_W = 16;
  localparam reg_addr_t ADDR_TIC_SKIPPED = 16'h031C;
  localparam int unsigned TIC_SKIPPED_COUNT_LSB = 0;
  localparam int unsigned TIC_SKIPPED_COUNT_W = 16;

  localparam reg_addr_t ADDR_PPS_CTRL = 16'h0320;
  localparam int unsigned PPS_CTRL_ENABLE_LSB = 0;
  localparam int unsigned PPS_CTRL_ENABLE_W = 1;
  localparam reg_data_t PPS_CTRL_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_PPS_TIME_LO = 16'h0324;
  localparam reg_data_t PPS_TIME_LO_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_PPS_TIME_HI = 16'h0328;
  localparam reg_data_t PPS_TIME_HI_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_PPS_WIDTH = 16'h032C;
  localparam reg_data_t PPS_WIDTH_RESET = 32'h007A1200;
  localparam reg_addr_t ADDR_PPS_PERIOD_LO = 16'h0330;
  localparam reg_data_t PPS_PERIOD_LO_RESET = 32'h04C4B400;
  localparam reg_addr_t ADDR_PPS_PERIOD_HI = 16'h0334;
  localparam reg_data_t PPS_PERIOD_HI_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_EVENT_CTRL = 16'h0340;
  localparam int unsigned EVENT_CTRL_ENABLE_LSB = 0;
  localparam int unsigned EVENT_CTRL_ENABLE_W = 2;
  localparam int unsigned EVENT_CTRL_EDGE0_LSB = 4;
  localparam int unsigned EVENT_CTRL_EDGE0_W = 2;
  localparam int unsigned EVENT_CTRL_EDGE1_LSB = 6;
  localparam int unsigned EVENT_CTRL_EDGE1_W = 2;
  localparam reg_data_t EVENT_CTRL_RESET = 32'h00000050;

  localparam reg_addr_t ADDR_EVENT0_MISSED = 16'h0344;
  localparam reg_addr_t ADDR_EVENT1_MISSED = 16'h0348;
  localparam int unsigned EVENT_MISSED_COUNT_LSB = 0;
  localparam int unsigned EVENT_MISSED_COUNT_W = 16;

  // RECORDS
  localparam reg_addr_t ADDR_REC_CTRL = 16'h0400;
  localparam int unsigned REC_CTRL_ENABLE_LSB = 0;
  localparam int unsigned REC_CTRL_ENABLE_W = 1;
  localparam int unsigned REC_CTRL_RESTART_LSB = 1;
  localparam int unsigned REC_CTRL_RESTART_W = 1;
  localparam reg_data_t REC_CTRL_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_REC_BASE = 16'h0404;
  localparam int unsigned REC_BASE_ADDR_LSB = 6;
  localparam int unsigned REC_BASE_ADDR_W = 26;
  localparam reg_data_t REC_BASE_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_REC_SIZE = 16'h0408;
  localparam int unsigned REC_SIZE_VALUE_LSB = 0;
  localparam int unsigned REC_SIZE_VALUE_W = 16;
  localparam reg_data_t REC_SIZE_RESET = 32'h00000040;
  localparam reg_data_t REC_SIZE_MIN = 32'h00000002;

  localparam reg_addr_t ADDR_REC_RD_INDEX = 16'h040C;
  localparam int unsigned REC_RD_INDEX_VALUE_LSB = 0;
  localparam int unsigned REC_RD_INDEX_VALUE_W = 16;
  localparam reg_data_t REC_RD_INDEX_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_REC_WR_INDEX = 16'h0410;
  localparam int unsigned REC_WR_INDEX_VALUE_LSB = 0;
  localparam int unsigned REC_WR_INDEX_VALUE_W = 16;

  localparam reg_addr_t ADDR_REC_STATUS = 16'h0414;
  localparam int unsigned REC_STATUS_STOPPED_LSB = 0;
  localparam int unsigned REC_STATUS_STOPPED_W = 1;
  localparam int unsigned REC_STATUS_IDLE_LSB = 1;
  localparam int unsigned REC_STATUS_IDLE_W = 1;

  localparam reg_addr_t ADDR_REC_COAL_COUNT = 16'h0418;
  localparam int unsigned REC_COAL_COUNT_VALUE_LSB = 0;
  localparam int unsigned REC_COAL_COUNT_VALUE_W = 16;
  localparam reg_data_t REC_COAL_COUNT_RESET = 32'h00000001;

  localparam reg_addr_t ADDR_REC_COAL_TIMEOUT = 16'h041C;
  localparam reg_data_t REC_COAL_TIMEOUT_RESET = 32'h00000000;

  localparam reg_addr_t ADDR_REC_NEXT_SEQ = 16'h0420;

  localparam reg_addr_t REC_DROPS_BASE = 16'h0440;
  localparam reg_addr_t REC_DROPS_STRIDE = 16'h0004;
  localparam int unsigned REC_DROPS_COUNT = 9;
  localparam int unsigned REC_DROPS_VALUE_LSB = 0;
  localparam int unsigned REC_DROPS_VALUE_W = 16;

  // Clone, loop profiles, bit synchronization, snapshot and search sit in this range
  localparam reg_addr_t UNIT_REGS_BASE = 16'h0500;
  localparam reg_addr_t UNIT_REGS_END = 16'h0C00;

  // CLONE
  localparam reg_addr_t ADDR_CLONE_SLOTS = 16'h0500;
  localparam int unsigned CLONE_SLOTS_SOURCE_LSB = 0;
  localparam int unsigned CLONE_SLOTS_SOURCE_W = 6;
  localparam int unsigned CLONE_SLOTS_TARGET_LSB = 8;
  localparam int unsigned CLONE_SLOTS_TARGET_W = 6;
  localparam int unsigned CLONE_SLOTS_ANTENNA_LSB = 16;
  localparam int unsigned CLONE_SLOTS_ANTENNA_W = 2;
  localparam reg_data_t CLONE_SLOTS_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_CLONE_CODE_OFFSET = 16'h0504;
  localparam reg_data_t CLONE_CODE_OFFSET_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_CLONE_CARR_OFFSET = 16'h0508;
  localparam reg_data_t CLONE_CARR_OFFSET_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_CLONE_FREQ_OFFSET = 16'h050C;
  localparam reg_data_t CLONE_FREQ_OFFSET_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_CLONE_MODE = 16'h0510;
  localparam int unsigned CLONE_MODE_INT_LEN_LSB = 0;
  localparam int unsigned CLONE_MODE_INT_LEN_W = 5;
  localparam int unsigned CLONE_MODE_PROFILE_LSB = 8;
  localparam int unsigned CLONE_MODE_PROFILE_W = 3;
  localparam reg_data_t CLONE_MODE_RESET = 32'h00000001;
  localparam reg_addr_t ADDR_CLONE_CTRL = 16'h0514;
  localparam int unsigned CLONE_CTRL_START_LSB = 0;
  localparam int unsigned CLONE_CTRL_START_W = 1;
  localparam reg_addr_t ADDR_CLONE_STATUS = 16'h0518;
  localparam int unsigned CLONE_STATUS_BUSY_LSB = 0;
  localparam int unsigned CLONE_STATUS_BUSY_W = 1;
  localparam int unsigned CLONE_STATUS_DONE_LSB = 1;
  localparam int unsigned CLONE_STATUS_DONE_W = 1;
  localparam int unsigned CLONE_STATUS_ABORTED_LSB = 2;
  localparam int unsigned CLONE_STATUS_ABORTED_W = 1;
  localparam int unsigned CLONE_STATUS_REJECTED_LSB = 3;
  localparam int unsigned CLONE_STATUS_REJECTED_W = 1;

  // LOOP PROFILES
  localparam reg_addr_t LOOP_PROFILE_BASE = 16'h0600;
  localparam reg_addr_t LOOP_PROFILE_STRIDE = 16'h0040;
  localparam int unsigned LOOP_PROFILE_COUNT = 8;
  localparam reg_addr_t ADDR_LOOP_CTRL = 16'h0000;
  localparam int unsigned LOOP_CTRL_PLL_ORDER_LSB = 0;
  localparam int unsigned LOOP_CTRL_PLL_ORDER_W = 2;
  localparam int unsigned LOOP_CTRL_AMBIGUITY_LSB = 2;
  localparam int unsigned LOOP_CTRL_AMBIGUITY_W = 1;
  localparam int unsigned LOOP_CTRL_FLL_LSB = 3;
  localparam int unsigned LOOP_CTRL_FLL_W = 1;
  localparam reg_data_t LOOP_CTRL_RESET = 32'h00000002;
  localparam reg_data_t LOOP_COEFF_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_LOOP_PLL_K1 = 16'h0004;
  localparam reg_addr_t ADDR_LOOP_PLL_K2 = 16'h0008;
  localparam reg_addr_t ADDR_LOOP_PLL_K3 = 16'h000C;
  localparam reg_addr_t ADDR_LOOP_FLL_K1 = 16'h0010;
  localparam reg_addr_t ADDR_LOOP_FLL_K2 = 16'h0014;
  localparam reg_addr_t ADDR_LOOP_DLL_K1 = 16'h0018;
  localparam reg_addr_t ADDR_LOOP_LOCK = 16'h001C;
  localparam int unsigned LOOP_LOCK_THRESHOLD_LSB = 0;
  localparam int unsigned LOOP_LOCK_THRESHOLD_W = 16;
  localparam int unsigned LOOP_LOCK_LOSS_TIME_LSB = 16;
  localparam int unsigned LOOP_LOCK_LOSS_TIME_W = 16;
  localparam reg_data_t LOOP_LOCK_RESET = 32'h00000000;

  // BIT SYNCHRONIZATION
  localparam reg_addr_t ADDR_BSYNC_CTRL = 16'h0800;
  localparam int unsigned BSYNC_CTRL_AUTO_LSB = 0;
  localparam int unsigned BSYNC_CTRL_AUTO_W = 1;
  localparam int unsigned BSYNC_CTRL_INT_LEN_LSB = 8;
  localparam int unsigned BSYNC_CTRL_INT_LEN_W = 5;
  localparam int unsigned BSYNC_CTRL_PROFILE_LSB = 16;
  localparam int unsigned BSYNC_CTRL_PROFILE_W = 3;
  localparam reg_data_t BSYNC_CTRL_RESET = 32'h00001400;
  localparam reg_addr_t ADDR_BSYNC_GPS = 16'h0804;
  localparam reg_addr_t ADDR_BSYNC_GLO = 16'h0808;
  localparam int unsigned BSYNC_THRESHOLD_LSB = 0;
  localparam int unsigned BSYNC_THRESHOLD_W = 16;
  localparam int unsigned BSYNC_MARGIN_LSB = 16;
  localparam int unsigned BSYNC_MARGIN_W = 16;
  localparam reg_data_t BSYNC_GPS_RESET = 32'h00000000;
  localparam reg_data_t BSYNC_GLO_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_BSYNC_MARK = 16'h080C;
  localparam int unsigned BSYNC_MARK_ERRORS_LSB = 0;
  localparam int unsigned BSYNC_MARK_ERRORS_W = 5;
  localparam reg_data_t BSYNC_MARK_RESET = 32'h00000000;

  // SNAPSHOT
  localparam reg_addr_t ADDR_SNAP_CTRL = 16'h0900;
  localparam int unsigned SNAP_CTRL_START_LSB = 0;
  localparam int unsigned SNAP_CTRL_START_W = 1;
  localparam reg_addr_t ADDR_SNAP_SOURCE = 16'h0904;
  localparam int unsigned SNAP_SOURCE_ANTENNA_LSB = 0;
  localparam int unsigned SNAP_SOURCE_ANTENNA_W = 2;
  localparam int unsigned SNAP_SOURCE_BAND_LSB = 4;
  localparam int unsigned SNAP_SOURCE_BAND_W = 1;
  localparam int unsigned SNAP_SOURCE_FDMA_LSB = 8;
  localparam int unsigned SNAP_SOURCE_FDMA_W = 4;
  localparam reg_data_t SNAP_SOURCE_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_SNAP_LENGTH = 16'h0908;
  localparam int unsigned SNAP_LENGTH_VALUE_LSB = 0;
  localparam int unsigned SNAP_LENGTH_VALUE_W = 17;
  localparam reg_data_t SNAP_LENGTH_RESET = 32'h00010000;
  localparam reg_data_t SNAP_LENGTH_MAX = 32'h00010000;
  localparam reg_addr_t ADDR_SNAP_RATE = 16'h090C;
  localparam int unsigned SNAP_RATE_HALF_LSB = 0;
  localparam int unsigned SNAP_RATE_HALF_W = 1;
  localparam reg_data_t SNAP_RATE_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_SNAP_START_LO = 16'h0910;
  localparam reg_addr_t ADDR_SNAP_START_HI = 16'h0914;
  localparam reg_addr_t ADDR_SNAP_PHASE = 16'h0918;
  localparam reg_addr_t ADDR_SNAP_STATUS = 16'h091C;
  localparam int unsigned SNAP_STATUS_BUSY_LSB = 0;
  localparam int unsigned SNAP_STATUS_BUSY_W = 1;
  localparam int unsigned SNAP_STATUS_DONE_LSB = 1;
  localparam int unsigned SNAP_STATUS_DONE_W = 1;
  localparam int unsigned SNAP_STATUS_REJECTED_LSB = 2;
  localparam int unsigned SNAP_STATUS_REJECTED_W = 1;
  localparam int unsigned SNAP_STATUS_COMPLETE_LSB = 3;
  localparam int unsigned SNAP_STATUS_COMPLETE_W = 1;

  // SEARCH AND RESULTS
  localparam reg_addr_t ADDR_ACQ_CTRL = 16'h0A00;
  localparam int unsigned ACQ_CTRL_START_LSB = 0;
  localparam int unsigned ACQ_CTRL_START_W = 1;
  localparam reg_addr_t ADDR_ACQ_SIGNAL = 16'h0A04;
  localparam int unsigned ACQ_SIGNAL_PRN_LSB = 0;
  localparam int unsigned ACQ_SIGNAL_PRN_W = 6;
  localparam int unsigned ACQ_SIGNAL_BAND_LSB = 8;
  localparam int unsigned ACQ_SIGNAL_BAND_W = 1;
  localparam reg_data_t ACQ_SIGNAL_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_ACQ_LAGS = 16'h0A08;
  localparam int unsigned ACQ_LAGS_FIRST_LSB = 0;
  localparam int unsigned ACQ_LAGS_FIRST_W = 8;
  localparam int unsigned ACQ_LAGS_COUNT_LSB = 16;
  localparam int unsigned ACQ_LAGS_COUNT_W = 8;
  localparam reg_data_t ACQ_LAGS_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_ACQ_BINS = 16'h0A0C;
  localparam int unsigned ACQ_BINS_FIRST_LSB = 0;
  localparam int unsigned ACQ_BINS_FIRST_W = 16;
  localparam int unsigned ACQ_BINS_COUNT_LSB = 16;
  localparam int unsigned ACQ_BINS_COUNT_W = 8;
  localparam reg_data_t ACQ_BINS_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_ACQ_BIN_SPACING = 16'h0A10;
  localparam reg_data_t ACQ_BIN_SPACING_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_ACQ_INTEGRATION = 16'h0A14;
  localparam int unsigned ACQ_INTEGRATION_COHERENT_LSB = 0;
  localparam int unsigned ACQ_INTEGRATION_COHERENT_W = 4;
  localparam int unsigned ACQ_INTEGRATION_NONCOHERENT_LSB = 8;
  localparam int unsigned ACQ_INTEGRATION_NONCOHERENT_W = 8;
  localparam reg_data_t ACQ_INTEGRATION_RESET = 32'h00000101;
  localparam reg_addr_t ADDR_ACQ_STATUS = 16'h0A18;
  localparam int unsigned ACQ_STATUS_BUSY_LSB = 0;
  localparam int unsigned ACQ_STATUS_BUSY_W = 1;
  localparam int unsigned ACQ_STATUS_DONE_LSB = 1;
  localparam int unsigned ACQ_STATUS_DONE_W = 1;
  localparam int unsigned ACQ_STATUS_REJECTED_LSB = 2;
  localparam int unsigned ACQ_STATUS_REJECTED_W = 1;

  localparam reg_addr_t ACQ_RESULT_BASE = 16'h0B00;
  localparam reg_addr_t ACQ_RESULT_STRIDE = 16'h0010;
  localparam int unsigned ACQ_RESULT_COUNT = 4;
  localparam reg_addr_t ADDR_ACQ_RESULT_POWER = 16'h0000;
  localparam reg_addr_t ADDR_ACQ_RESULT_CELL = 16'h0004;
  localparam int unsigned ACQ_RESULT_CELL_LAG_LSB = 0;
  localparam int unsigned ACQ_RESULT_CELL_LAG_W = 16;
  localparam int unsigned ACQ_RESULT_CELL_BIN_LSB = 16;
  localparam int unsigned ACQ_RESULT_CELL_BIN_W = 8;
  localparam reg_addr_t ADDR_ACQ_NOISE_SUM = 16'h0B40;
  localparam reg_addr_t ADDR_ACQ_NOISE_COUNT = 16'h0B44;

  // ATTITUDE DIFFERENCES
  localparam reg_addr_t ADDR_ATT_CTRL = 16'h0D00;
  localparam int unsigned ATT_CTRL_SHARE_LSB = 0;
  localparam int unsigned ATT_CTRL_SHARE_W = 6;
  localparam reg_data_t ATT_CTRL_RESET = 32'h00000018;

  localparam reg_addr_t ADDR_ATT_SLIP = 16'h0D04;
  localparam int unsigned ATT_SLIP_THRESHOLD_LSB = 0;
  localparam int unsigned ATT_SLIP_THRESHOLD_W = 24;
  localparam reg_data_t ATT_SLIP_RESET = 32'h00004000;

  localparam reg_addr_t ADDR_ATT_STATUS = 16'h0D08;
  localparam int unsigned ATT_STATUS_TIC_LSB = 0;
  localparam int unsigned ATT_STATUS_TIC_W = 16;

  localparam reg_addr_t ADDR_ATT_SLIPS = 16'h0D0C;
  localparam int unsigned ATT_SLIPS_COUNT_LSB = 0;
  localparam int unsigned ATT_SLIPS_COUNT_W = 16;

  // Pair p has its two words at ATT_PAIR_BASE + 8p
  localparam reg_addr_t ATT_PAIR_BASE = 16'h0E00;
  localparam reg_addr_t ATT_PAIR_STRIDE = 16'h0008;
  localparam int unsigned ATT_PAIR_COUNT = 36;
  localparam int unsigned ATT_PAIR_SLOT_A_LSB = 0;
  localparam int unsigned ATT_PAIR_SLOT_A_W = 6;
  localparam int unsigned ATT_PAIR_SLOT_B_LSB = 8;
  localparam int unsigned ATT_PAIR_SLOT_B_W = 6;
  localparam int unsigned ATT_PAIR_ENABLE_LSB = 31;
  localparam int unsigned ATT_PAIR_ENABLE_W = 1;
  localparam reg_data_t ATT_PAIR_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_ATT_OFFSET = 16'h0004;
  localparam int unsigned ATT_OFFSET_VALUE_LSB = 0;
  localparam int unsigned ATT_OFFSET_VALUE_W = 32;
  localparam reg_data_t ATT_OFFSET_RESET = 32'h00000000;

  // INTERFERENCE MITIGATION
  // One block of 0x40 per antenna, with the blanker first and then four words per notch section
  localparam reg_addr_t NOTCH_BASE = 16'h0C00;
  localparam reg_addr_t NOTCH_STRIDE = 16'h0040;
  localparam int unsigned NOTCH_COUNT = 4;

  localparam reg_addr_t ADDR_BLANK_CTRL = 16'h0000;
  localparam int unsigned BLANK_CTRL_ENABLE_LSB = 0;
  localparam int unsigned BLANK_CTRL_ENABLE_W = 1;
  localparam int unsigned BLANK_CTRL_THRESHOLD_LSB = 8;
  localparam int unsigned BLANK_CTRL_THRESHOLD_W = 5;
  localparam int unsigned BLANK_CTRL_PRE_LSB = 16;
  localparam int unsigned BLANK_CTRL_PRE_W = 4;
  localparam int unsigned BLANK_CTRL_POST_LSB = 24;
  localparam int unsigned BLANK_CTRL_POST_W = 8;
  localparam reg_data_t BLANK_CTRL_RESET = 32'h00001000;

  localparam reg_addr_t ADDR_BLANK_WINDOW = 16'h0004;
  localparam int unsigned BLANK_WINDOW_WINDOW_LSB = 0;
  localparam int unsigned BLANK_WINDOW_WINDOW_W = 4;
  localparam reg_data_t BLANK_WINDOW_RESET = 32'h00000008;

  localparam reg_addr_t ADDR_BLANK_COUNT = 16'h0008;
  localparam int unsigned BLANK_COUNT_COUNT_LSB = 0;
  localparam int unsigned BLANK_COUNT_COUNT_W = 16;

  localparam reg_addr_t ADDR_NOTCH_STATUS = 16'h000C;
  localparam int unsigned NOTCH_STATUS_ENGAGED_LSB = 0;
  localparam int unsigned NOTCH_STATUS_ENGAGED_W = 2;

  // Fields shared by the control words of both sections
  localparam int unsigned NOTCH_CTRL_MODE_LSB = 0;
  localparam int unsigned NOTCH_CTRL_MODE_W = 2;
  localparam int unsigned NOTCH_CTRL_RADIUS_LSB = 4;
  localparam int unsigned NOTCH_CTRL_RADIUS_W = 4;
  localparam int unsigned NOTCH_CTRL_STEP_LSB = 8;
  localparam int unsigned NOTCH_CTRL_STEP_W = 5;
  localparam int unsigned NOTCH_CTRL_ENGAGE_LSB = 16;
  localparam int unsigned NOTCH_CTRL_ENGAGE_W = 5;
  localparam int unsigned NOTCH_CTRL_RELEASE_LSB = 24;
  localparam int unsigned NOTCH_CTRL_RELEASE_W = 5;
  localparam int unsigned NOTCH_POWER_VALUE_LSB = 0;
  localparam int unsigned NOTCH_POWER_VALUE_W = 28;

  localparam reg_addr_t ADDR_NOTCH_CTRL0 = 16'h0010;
  localparam reg_data_t NOTCH_CTRL0_RESET = 32'h05031060;
  localparam reg_addr_t ADDR_NOTCH_FREQ0 = 16'h0014;
  localparam reg_data_t NOTCH_FREQ0_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_NOTCH_TRACK0 = 16'h0018;
  localparam reg_addr_t ADDR_NOTCH_POWER0 = 16'h001C;

  localparam reg_addr_t ADDR_NOTCH_CTRL1 = 16'h0020;
  localparam reg_data_t NOTCH_CTRL1_RESET = 32'h05031060;
  localparam reg_addr_t ADDR_NOTCH_FREQ1 = 16'h0024;
  localparam reg_data_t NOTCH_FREQ1_RESET = 32'h00000000;
  localparam reg_addr_t ADDR_NOTCH_TRACK1 = 16'h0028;
  localparam reg_addr_t ADDR_NOTCH_POWER1 = 16'h002C;

  // INERTIAL AIDING
  localparam reg_addr_t ADDR_AID_CTRL = 16'h0F40;
  localparam int unsigned AID_CTRL_MAX_AGE_LSB = 0;
  localparam int unsigned AID_CTRL_MAX_AGE_W = 16;
  localparam reg_data_t AID_CTRL_RESET = 32'h00000064;

  localparam reg_addr_t ADDR_AID_STATUS = 16'h0F44;
  localparam int unsigned AID_STATUS_LEVEL_LSB = 0;
  localparam int unsigned AID_STATUS_LEVEL_W = 7;
  localparam int unsigned AID_STATUS_READY_LSB = 8;
  localparam int unsigned AID_STATUS_READY_W = 1;

  localparam reg_addr_t ADDR_AID_TAKEN = 16'h0F48;

  localparam reg_addr_t ADDR_AID_DROP_A = 16'h0F4C;
  localparam int unsigned AID_DROP_A_RANGE_LSB = 0;
  localparam int unsigned AID_DROP_A_RANGE_W = 16;
  localparam int unsigned AID_DROP_A_IDLE_LSB = 16;
  localparam int unsigned AID_DROP_A_IDLE_W = 16;

  localparam reg_addr_t ADDR_AID_DROP_B = 16'h0F50;
  localparam int unsigned AID_DROP_B_SOFT_LSB = 0;
  localparam int unsigned AID_DROP_B_SOFT_W = 16;
  localparam int unsigned AID_DROP_B_GEN_LSB = 16;
  localparam int unsigned AID_DROP_B_GEN_W = 16;

  localparam reg_addr_t ADDR_AID_DROP_C = 16'h0F54;
  localparam int unsigned AID_DROP_C_FRAME_LSB = 0;
  localparam int unsigned AID_DROP_C_FRAME_W = 16;

  // SLOT WINDOWS
  localparam reg_addr_t SLOT_BASE = 16'h1000;
  localparam reg_addr_t SLOT_STRIDE = 16'h0080;
  localparam int unsigned SLOT_COUNT = 48;

  // Context word w sits at 8w (low half) and 8w + 4 (high half)
  localparam reg_addr_t ADDR_SLOT_CTX_PARAM_LO = 16'h0000;
  localparam reg_addr_t ADDR_SLOT_CTX_PARAM_HI = 16'h0004;
  localparam reg_addr_t ADDR_SLOT_CTX_CARR_LO = 16'h0008;
  localparam reg_addr_t ADDR_SLOT_CTX_CARR_HI = 16'h000C;
  localparam reg_addr_t ADDR_SLOT_CTX_RATES_LO = 16'h0010;
  localparam reg_addr_t ADDR_SLOT_CTX_RATES_HI = 16'h0014;
  localparam reg_addr_t ADDR_SLOT_CTX_CODE_LO = 16'h0018;
  localparam reg_addr_t ADDR_SLOT_CTX_CODE_HI = 16'h001C;
  localparam reg_addr_t ADDR_SLOT_CTX_CTRL_LO = 16'h0020;
  localparam reg_addr_t ADDR_SLOT_CTX_CTRL_HI = 16'h0024;
  localparam reg_addr_t ADDR_SLOT_CTX_RATE_A_LO = 16'h0028;
  localparam reg_addr_t ADDR_SLOT_CTX_RATE_A_HI = 16'h002C;
  localparam reg_addr_t ADDR_SLOT_CTX_RATE_B_LO = 16'h0030;
  localparam reg_addr_t ADDR_SLOT_CTX_RATE_B_HI = 16'h0034;
  localparam reg_addr_t ADDR_SLOT_CTX_MODE_LO = 16'h0038;
  localparam reg_addr_t ADDR_SLOT_CTX_MODE_HI = 16'h003C;
  localparam int unsigned SLOT_CTX_WRITABLE_WORDS = 5;  // words 0 to 4

  // Registers of the loops at 0x50 + 4w and of bit synchronization at 0x70 + 4w
  localparam reg_addr_t ADDR_SLOT_LOOP = 16'h0050;
  localparam int unsigned SLOT_LOOP_WORDS = 8;
  localparam reg_addr_t ADDR_SLOT_BSYNC = 16'h0070;
  localparam int unsigned SLOT_BSYNC_WORDS = 4;

  localparam int unsigned SLOT_CTX_PARAM_LO_BAND_LSB = 0;
  localparam int unsigned SLOT_CTX_PARAM_LO_BAND_W = 1;
  localparam int unsigned SLOT_CTX_PARAM_LO_ANTENNA_LSB = 1;
  localparam int unsigned SLOT_CTX_PARAM_LO_ANTENNA_W = 2;
  localparam int unsigned SLOT_CTX_PARAM_LO_PRN_LSB = 3;
  localparam int unsigned SLOT_CTX_PARAM_LO_PRN_W = 6;
  localparam int unsigned SLOT_CTX_PARAM_LO_FDMA_LSB = 9;
  localparam int unsigned SLOT_CTX_PARAM_LO_FDMA_W = 4;
  localparam int unsigned SLOT_CTX_PARAM_LO_RATE_HW_LSB = 13;
  localparam int unsigned SLOT_CTX_PARAM_LO_RATE_HW_W = 1;
  localparam int unsigned SLOT_CTX_PARAM_LO_MODE_HW_LSB = 14;
  localparam int unsigned SLOT_CTX_PARAM_LO_MODE_HW_W = 1;
  localparam int unsigned SLOT_CTX_PARAM_LO_PROFILE_LSB = 15;
  localparam int unsigned SLOT_CTX_PARAM_LO_PROFILE_W = 3;
  localparam int unsigned SLOT_CTX_PARAM_LO_START_BLOCK_LSB = 18;  // start_block[13:0]
  localparam int unsigned SLOT_CTX_PARAM_LO_START_BLOCK_W = 14;
  localparam int unsigned SLOT_CTX_PARAM_HI_START_BLOCK_LSB = 0;  // start_block[15:14]
  localparam int unsigned SLOT_CTX_PARAM_HI_START_BLOCK_W = 2;

  localparam int unsigned SLOT_CTX_CTRL_LO_PROFILE_LSB = 0;
  localparam int unsigned SLOT_CTX_CTRL_LO_PROFILE_W = 3;
  localparam int unsigned SLOT_CTX_CTRL_LO_WIPE_LSB = 3;
  localparam int unsigned SLOT_CTX_CTRL_LO_WIPE_W = 1;
  localparam int unsigned SLOT_CTX_CTRL_LO_PARTIAL_LSB = 4;
  localparam int unsigned SLOT_CTX_CTRL_LO_PARTIAL_W = 5;
  localparam int unsigned SLOT_CTX_CTRL_LO_SPACING_LSB = 9;
  localparam int unsigned SLOT_CTX_CTRL_LO_SPACING_W = 3;
  localparam int unsigned SLOT_CTX_CTRL_LO_INT_LEN_LSB = 12;
  localparam int unsigned SLOT_CTX_CTRL_LO_INT_LEN_W = 5;
  localparam int unsigned SLOT_CTX_CTRL_LO_INVALID_LSB = 17;
  localparam int unsigned SLOT_CTX_CTRL_LO_INVALID_W = 1;
  localparam int unsigned SLOT_CTX_CTRL_LO_FIRST_LSB = 18;
  localparam int unsigned SLOT_CTX_CTRL_LO_FIRST_W = 1;
  localparam int unsigned SLOT_CTX_CTRL_LO_STARTED_LSB = 19;
  localparam int unsigned SLOT_CTX_CTRL_LO_STARTED_W = 1;
  localparam int unsigned SLOT_CTX_CTRL_LO_MODE_APPLIED_LSB = 20;
  localparam int unsigned SLOT_CTX_CTRL_LO_MODE_APPLIED_W = 1;
  localparam int unsigned SLOT_CTX_CTRL_LO_RATE_APPLIED_LSB = 21;
  localparam int unsigned SLOT_CTX_CTRL_LO_RATE_APPLIED_W = 1;
  localparam int unsigned SLOT_CTX_CTRL_LO_BEHIND_LSB = 22;
  localparam int unsigned SLOT_CTX_CTRL_LO_BEHIND_W = 1;
  localparam int unsigned SLOT_CTX_CTRL_LO_PART_CNT_LSB = 23;
  localparam int unsigned SLOT_CTX_CTRL_LO_PART_CNT_W = 5;
  localparam int unsigned SLOT_CTX_CTRL_LO_DUMP_CNT_LSB = 28;  // dump_cnt[3:0]
  localparam int unsigned SLOT_CTX_CTRL_LO_DUMP_CNT_W = 4;
  localparam int unsigned SLOT_CTX_CTRL_HI_DUMP_CNT_LSB = 0;  // dump_cnt[4]
  localparam int unsigned SLOT_CTX_CTRL_HI_DUMP_CNT_W = 1;
  localparam int unsigned SLOT_CTX_CTRL_HI_MS_IN_BIT_LSB = 1;
  localparam int unsigned SLOT_CTX_CTRL_HI_MS_IN_BIT_W = 5;
  localparam int unsigned SLOT_CTX_CTRL_HI_CHIP_LSB = 6;
  localparam int unsigned SLOT_CTX_CTRL_HI_CHIP_W = 10;
  localparam int unsigned SLOT_CTX_CTRL_HI_NEXT_BLOCK_LSB = 16;
  localparam int unsigned SLOT_CTX_CTRL_HI_NEXT_BLOCK_W = 16;

  localparam int unsigned SLOT_CTX_RATE_B_LO_CARR_STEP_LSB = 0;
  localparam int unsigned SLOT_CTX_RATE_B_LO_CARR_STEP_W = 16;
  localparam int unsigned SLOT_CTX_RATE_B_LO_CODE_STEP_LSB = 16;
  localparam int unsigned SLOT_CTX_RATE_B_LO_CODE_STEP_W = 16;

  // Slot commands and status
  localparam reg_addr_t ADDR_SLOT_CTRL = 16'h0040;
  localparam int unsigned SLOT_CTRL_ARM_LSB = 0;
  localparam int unsigned SLOT_CTRL_ARM_W = 1;
  localparam int unsigned SLOT_CTRL_DISABLE_LSB = 1;
  localparam int unsigned SLOT_CTRL_DISABLE_W = 1;
  localparam int unsigned SLOT_CTRL_COMMIT_RATE_LSB = 2;
  localparam int unsigned SLOT_CTRL_COMMIT_RATE_W = 1;
  localparam int unsigned SLOT_CTRL_COMMIT_MODE_LSB = 3;
  localparam int unsigned SLOT_CTRL_COMMIT_MODE_W = 1;

  localparam reg_addr_t ADDR_SLOT_STATUS = 16'h0044;
  localparam int unsigned SLOT_STATUS_STATE_LSB = 0;
  localparam int unsigned SLOT_STATUS_STATE_W = 2;
  localparam int unsigned SLOT_STATUS_GENERATION_LSB = 2;
  localparam int unsigned SLOT_STATUS_GENERATION_W = 4;
  localparam int unsigned SLOT_STATUS_RATE_PENDING_LSB = 6;
  localparam int unsigned SLOT_STATUS_RATE_PENDING_W = 1;
  localparam int unsigned SLOT_STATUS_MODE_PENDING_LSB = 7;
  localparam int unsigned SLOT_STATUS_MODE_PENDING_W = 1;
  localparam int unsigned SLOT_STATE_IDLE = 0;
  localparam int unsigned SLOT_STATE_ARMED = 1;
  localparam int unsigned SLOT_STATE_RUNNING = 2;
  localparam int unsigned SLOT_STATE_FAULTED = 3;

  localparam reg_addr_t ADDR_SLOT_FLAGS = 16'h0048;
  localparam int unsigned SLOT_FLAGS_START_MISSED_LSB = 0;
  localparam int unsigned SLOT_FLAGS_START_MISSED_W = 1;
  localparam int unsigned SLOT_FLAGS_RATE_LATE_LSB = 1;
  localparam int unsigned SLOT_FLAGS_RATE_LATE_W = 1;
  localparam int unsigned SLOT_FLAGS_MODE_LATE_LSB = 2;
  localparam int unsigned SLOT_FLAGS_MODE_LATE_W = 1;
  localparam int unsigned SLOT_FLAGS_REFUSED_LSB = 3;
  localparam int unsigned SLOT_FLAGS_REFUSED_W = 1;
  localparam int unsigned SLOT_FLAGS_FAULT_LSB = 4;
  localparam int unsigned SLOT_FLAGS_FAULT_W = 1;
  localparam int unsigned SLOT_FLAGS_RESYNC_LOST_LSB = 5;
  localparam int unsigned SLOT_FLAGS_RESYNC_LOST_W = 1;

  // AXI RESPONSES
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

endpackage
