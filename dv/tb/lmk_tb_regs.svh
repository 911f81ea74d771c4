// GLOBAL
localparam bit [15:0] R_ID = lmk_reg_pkg::ADDR_ID;
localparam bit [15:0] R_VERSION = lmk_reg_pkg::ADDR_VERSION;
localparam bit [15:0] R_FE_CTRL = lmk_reg_pkg::ADDR_FE_CTRL;
localparam bit [15:0] R_STATUS = lmk_reg_pkg::ADDR_STATUS;
localparam bit [15:0] R_IRQ_STATUS = lmk_reg_pkg::ADDR_IRQ_STATUS;
localparam bit [15:0] R_IRQ_ENABLE = lmk_reg_pkg::ADDR_IRQ_ENABLE;
localparam bit [15:0] R_IRQ_LINES = lmk_reg_pkg::ADDR_IRQ_LINES;
localparam bit [15:0] R_STROBE_ERR = lmk_reg_pkg::ADDR_STROBE_ERR;
localparam bit [15:0] R_CTX_CORRECTED = lmk_reg_pkg::ADDR_CTX_CORRECTED;
localparam bit [15:0] R_CTX_UNCORRECTED = lmk_reg_pkg::ADDR_CTX_UNCORRECTED;
localparam bit [15:0] R_LATE_UPDATES = lmk_reg_pkg::ADDR_LATE_UPDATES;
localparam bit [15:0] R_RING_OVERRUNS = lmk_reg_pkg::ADDR_RING_OVERRUNS;

// DFE
localparam bit [15:0] R_DFE_BASE = lmk_reg_pkg::DFE_BASE;
localparam bit [15:0] R_DFE_STRIDE = lmk_reg_pkg::DFE_STRIDE;

// SCHEDULER AND STAGING
localparam bit [15:0] R_GPS_BLOCK = lmk_reg_pkg::ADDR_GPS_BLOCK;
localparam bit [15:0] R_GLO_BLOCK = lmk_reg_pkg::ADDR_GLO_BLOCK;
localparam bit [15:0] R_SCRUB_CTRL = lmk_reg_pkg::ADDR_SCRUB_CTRL;
localparam bit [15:0] R_RATE_CARR = lmk_reg_pkg::ADDR_RATE_CARR;
localparam bit [15:0] R_RATE_CODE = lmk_reg_pkg::ADDR_RATE_CODE;
localparam bit [15:0] R_RATE_STEPS = lmk_reg_pkg::ADDR_RATE_STEPS;
localparam bit [15:0] R_RATE_TARGET = lmk_reg_pkg::ADDR_RATE_TARGET;
localparam bit [15:0] R_MODE_FIELDS = lmk_reg_pkg::ADDR_MODE_FIELDS;
localparam bit [15:0] R_MODE_TARGET = lmk_reg_pkg::ADDR_MODE_TARGET;

// TIMEBASE
localparam bit [15:0] R_SAMPLE_LO = lmk_reg_pkg::ADDR_SAMPLE_LO;
localparam bit [15:0] R_SAMPLE_HI = lmk_reg_pkg::ADDR_SAMPLE_HI;
localparam bit [15:0] R_TIC_CTRL = lmk_reg_pkg::ADDR_TIC_CTRL;
localparam bit [15:0] R_TIC_PERIOD = lmk_reg_pkg::ADDR_TIC_PERIOD;
localparam bit [15:0] R_TIC_FIRST_LO = lmk_reg_pkg::ADDR_TIC_FIRST_LO;
localparam bit [15:0] R_TIC_FIRST_HI = lmk_reg_pkg::ADDR_TIC_FIRST_HI;
localparam bit [15:0] R_TIC_NUMBER = lmk_reg_pkg::ADDR_TIC_NUMBER;
localparam bit [15:0] R_TIC_SKIPPED = lmk_reg_pkg::ADDR_TIC_SKIPPED;
localparam bit [15:0] R_PPS_CTRL = lmk_reg_pkg::ADDR_PPS_CTRL;
localparam bit [15:0] R_PPS_TIME_LO = lmk_reg_pkg::ADDR_PPS_TIME_LO;
localparam bit [15:0] R_PPS_TIME_HI = lmk_reg_pkg::ADDR_PPS_TIME_HI;
localparam bit [15:0] R_PPS_WIDTH = lmk_reg_pkg::ADDR_PPS_WIDTH;
localparam bit [15:0] R_PPS_PERIOD_LO = lmk_reg_pkg::ADDR_PPS_PERIOD_LO;
localparam bit [15:0] R_PPS_PERIOD_HI = lmk_reg_pkg::ADDR_PPS_PERIOD_HI;
localparam bit [15:0] R_EVENT_CTRL = lmk_reg_pkg::ADDR_EVENT_CTRL;
localparam bit [15:0] R_EVENT0_MISSED = lmk_reg_pkg::ADDR_EVENT0_MISSED;
localparam bit [15:0] R_EVENT1_MISSED = lmk_reg_pkg::ADDR_EVENT1_MISSED;

// RECORDS
localparam bit [15:0] R_REC_CTRL = lmk_reg_pkg::ADDR_REC_CTRL;
localparam bit [15:0] R_REC_BASE = lmk_reg_pkg::ADDR_REC_BASE;
localparam bit [15:0] R_REC_SIZE = lmk_reg_pkg::ADDR_REC_SIZE;
localparam bit [15:0] R_REC_RD_INDEX = lmk_reg_pkg::ADDR_REC_RD_INDEX;
localparam bit [15:0] R_REC_WR_INDEX = lmk_reg_pkg::ADDR_REC_WR_INDEX;
localparam bit [15:0] R_REC_STATUS = lmk_reg_pkg::ADDR_REC_STATUS;
localparam bit [15:0] R_REC_COAL_COUNT = lmk_reg_pkg::ADDR_REC_COAL_COUNT;
localparam bit [15:0] R_REC_COAL_TIMEOUT = lmk_reg_pkg::ADDR_REC_COAL_TIMEOUT;
localparam bit [15:0] R_REC_NEXT_SEQ = lmk_reg_pkg::ADDR_REC_NEXT_SEQ;
localparam bit [15:0] R_REC_DROPS = lmk_reg_pkg::REC_DROPS_BASE;

// CLONE
localparam bit [15:0] R_CLONE_SLOTS = lmk_reg_pkg::ADDR_CLONE_SLOTS;
localparam bit [15:0] R_CLONE_CODE_OFFSET = lmk_reg_pkg::ADDR_CLONE_CODE_OFFSET;
localparam bit [15:0] R_CLONE_CARR_OFFSET = lmk_reg_pkg::ADDR_CLONE_CARR_OFFSET;
localparam bit [15:0] R_CLONE_FREQ_OFFSET = lmk_reg_pkg::ADDR_CLONE_FREQ_OFFSET;
localparam bit [15:0] R_CLONE_MODE = lmk_reg_pkg::ADDR_CLONE_MODE;
localparam bit [15:0] R_CLONE_CTRL = lmk_reg_pkg::ADDR_CLONE_CTRL;
localparam bit [15:0] R_CLONE_STATUS = lmk_reg_pkg::ADDR_CLONE_STATUS;

// LOOP PROFILES, OFFSETS FROM THE PROFILE BASE
localparam bit [15:0] R_LOOP_PROFILE_BASE = lmk_reg_pkg::LOOP_PROFILE_BASE;
localparam bit [15:0] R_LOOP_PROFILE_STRIDE = lmk_reg_pkg::LOOP_PROFILE_STRIDE;
localparam bit [15:0] R_LOOP_CTRL = lmk_reg_pkg::ADDR_LOOP_CTRL;
localparam bit [15:0] R_LOOP_PLL_K1 = lmk_reg_pkg::ADDR_LOOP_PLL_K1;
localparam bit [15:0] R_LOOP_PLL_K2 = lmk_reg_pkg::ADDR_LOOP_PLL_K2;
localparam bit [15:0] R_LOOP_PLL_K3 = lmk_reg_pkg::ADDR_LOOP_PLL_K3;
localparam bit [15:0] R_LOOP_FLL_K1 = lmk_reg_pkg::ADDR_LOOP_FLL_K1;
localparam bit [15:0] R_LOOP_FLL_K2 = lmk_reg_pkg::ADDR_LOOP_FLL_K2;
localparam bit [15:0] R_LOOP_DLL_K1 = lmk_reg_pkg::ADDR_LOOP_DLL_K1;
localparam bit [15:0] R_LOOP_LOCK = lmk_reg_pkg::ADDR_LOOP_LOCK;

// BIT SYNCHRONIZATION
localparam bit [15:0] R_BSYNC_CTRL = lmk_reg_pkg::ADDR_BSYNC_CTRL;
localparam bit [15:0] R_BSYNC_GPS = lmk_reg_pkg::ADDR_BSYNC_GPS;
localparam bit [15:0] R_BSYNC_GLO = lmk_reg_pkg::ADDR_BSYNC_GLO;
localparam bit [15:0] R_BSYNC_MARK = lmk_reg_pkg::ADDR_BSYNC_MARK;

// SNAPSHOT
localparam bit [15:0] R_SNAP_CTRL = lmk_reg_pkg::ADDR_SNAP_CTRL;
localparam bit [15:0] R_SNAP_SOURCE = lmk_reg_pkg::ADDR_SNAP_SOURCE;
localparam bit [15:0] R_SNAP_LENGTH = lmk_reg_pkg::ADDR_SNAP_LENGTH;
localparam bit [15:0] R_SNAP_RATE = lmk_reg_pkg::ADDR_SNAP_RATE;
localparam bit [15:0] R_SNAP_START_LO = lmk_reg_pkg::ADDR_SNAP_START_LO;
localparam bit [15:0] R_SNAP_START_HI = lmk_reg_pkg::ADDR_SNAP_START_HI;
localparam bit [15:0] R_SNAP_PHASE = lmk_reg_pkg::ADDR_SNAP_PHASE;
localparam bit [15:0] R_SNAP_STATUS = lmk_reg_pkg::ADDR_SNAP_STATUS;

// SEARCH AND RESULTS
localparam bit [15:0] R_ACQ_CTRL = lmk_reg_pkg::ADDR_ACQ_CTRL;
localparam bit [15:0] R_ACQ_SIGNAL = lmk_reg_pkg::ADDR_ACQ_SIGNAL;
localparam bit [15:0] R_ACQ_LAGS = lmk_reg_pkg::ADDR_ACQ_LAGS;
localparam bit [15:0] R_ACQ_BINS = lmk_reg_pkg::ADDR_ACQ_BINS;
localparam bit [15:0] R_ACQ_BIN_SPACING = lmk_reg_pkg::ADDR_ACQ_BIN_SPACING;
localparam bit [15:0] R_ACQ_INTEGRATION = lmk_reg_pkg::ADDR_ACQ_INTEGRATION;
localparam bit [15:0] R_ACQ_STATUS = lmk_reg_pkg::ADDR_ACQ_STATUS;
localparam bit [15:0] R_ACQ_RESULT_BASE = lmk_reg_pkg::ACQ_RESULT_BASE;
localparam bit [15:0] R_ACQ_RESULT_STRIDE = lmk_reg_pkg::ACQ_RESULT_STRIDE;
localparam bit [15:0] R_ACQ_RESULT_POWER = lmk_reg_pkg::ADDR_ACQ_RESULT_POWER;
localparam bit [15:0] R_ACQ_RESULT_CELL = lmk_reg_pkg::ADDR_ACQ_RESULT_CELL;
localparam bit [15:0] R_ACQ_NOISE_SUM = lmk_reg_pkg::ADDR_ACQ_NOISE_SUM;
localparam bit [15:0] R_ACQ_NOISE_COUNT = lmk_reg_pkg::ADDR_ACQ_NOISE_COUNT;

// INTERFERENCE MITIGATION, OFFSETS FROM THE ANTENNA BASE
localparam bit [15:0] R_NOTCH_BASE = lmk_reg_pkg::NOTCH_BASE;
localparam bit [15:0] R_NOTCH_STRIDE = lmk_reg_pkg::NOTCH_STRIDE;
localparam bit [15:0] R_BLANK_CTRL = lmk_reg_pkg::ADDR_BLANK_CTRL;
localparam bit [15:0] R_BLANK_WINDOW = lmk_reg_pkg::ADDR_BLANK_WINDOW;
localparam bit [15:0] R_BLANK_COUNT = lmk_reg_pkg::ADDR_BLANK_COUNT;
localparam bit [15:0] R_NOTCH_STATUS = lmk_reg_pkg::ADDR_NOTCH_STATUS;
localparam bit [15:0] R_NOTCH_CTRL0 = lmk_reg_pkg::ADDR_NOTCH_CTRL0;
localparam bit [15:0] R_NOTCH_FREQ0 = lmk_reg_pkg::ADDR_NOTCH_FREQ0;
localparam bit [15:0] R_NOTCH_TRACK0 = lmk_reg_pkg::ADDR_NOTCH_TRACK0;
localparam bit [15:0] R_NOTCH_POWER0 = lmk_reg_pkg::ADDR_NOTCH_POWER0;
localparam bit [15:0] R_NOTCH_CTRL1 = lmk_reg_pkg::ADDR_NOTCH_CTRL1;
localparam bit [15:0] R_NOTCH_FREQ1 = lmk_reg_pkg::ADDR_NOTCH_FREQ1;
localparam bit [15:0] R_NOTCH_TRACK1 = lmk_reg_pkg::ADDR_NOTCH_TRACK1;
localparam bit [15:0] R_NOTCH_POWER1 = lmk_reg_pkg::ADDR_NOTCH_POWER1;

// ATTITUDE DIFFERENCES
localparam bit [15:0] R_ATT_CTRL = lmk_reg_pkg::ADDR_ATT_CTRL;
localparam bit [15:0] R_ATT_SLIP = lmk_reg_pkg::ADDR_ATT_SLIP;
localparam bit [15:0] R_ATT_STATUS = lmk_reg_pkg::ADDR_ATT_STATUS;
localparam bit [15:0] R_ATT_SLIPS = lmk_reg_pkg::ADDR_ATT_SLIPS;
localparam bit [15:0] R_ATT_PAIR_BASE = lmk_reg_pkg::ATT_PAIR_BASE;
localparam bit [15:0] R_ATT_PAIR_STRIDE = lmk_reg_pkg::ATT_PAIR_STRIDE;
localparam bit [15:0] R_ATT_OFFSET = lmk_reg_pkg::ADDR_ATT_OFFSET;

// INERTIAL AIDING
localparam bit [15:0] R_AID_CTRL = lmk_reg_pkg::ADDR_AID_CTRL;
localparam bit [15:0] R_AID_STATUS = lmk_reg_pkg::ADDR_AID_STATUS;
localparam bit [15:0] R_AID_TAKEN = lmk_reg_pkg::ADDR_AID_TAKEN;
localparam bit [15:0] R_AID_DROP_A = lmk_reg_pkg::ADDR_AID_DROP_A;
localparam bit [15:0] R_AID_DROP_B = lmk_reg_pkg::ADDR_AID_DROP_B;
localparam bit [15:0] R_AID_DROP_C = lmk_reg_pkg::ADDR_AID_DROP_C;

// SLOTS
localparam bit [15:0] R_SLOT_BASE = lmk_reg_pkg::SLOT_BASE;
localparam bit [15:0] R_SLOT_STRIDE = lmk_reg_pkg::SLOT_STRIDE;
localparam bit [15:0] R_SLOT_CTRL = lmk_reg_pkg::ADDR_SLOT_CTRL;
localparam bit [15:0] R_SLOT_STATUS = lmk_reg_pkg::ADDR_SLOT_STATUS;
localparam bit [15:0] R_SLOT_FLAGS = lmk_reg_pkg::ADDR_SLOT_FLAGS;
localparam bit [15:0] R_SLOT_LOOP = lmk_reg_pkg::ADDR_SLOT_LOOP;
localparam bit [15:0] R_SLOT_BSYNC = lmk_reg_pkg::ADDR_SLOT_BSYNC;

localparam bit [1:0] RESP_OKAY = lmk_reg_pkg::RESP_OKAY;
localparam bit [1:0] RESP_SLVERR = lmk_reg_pkg::RESP_SLVERR;
