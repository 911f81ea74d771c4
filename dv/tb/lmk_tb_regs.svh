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

// SLOTS
localparam bit [15:0] R_SLOT_BASE = lmk_reg_pkg::SLOT_BASE;
localparam bit [15:0] R_SLOT_STRIDE = lmk_reg_pkg::SLOT_STRIDE;
localparam bit [15:0] R_SLOT_CTRL = lmk_reg_pkg::ADDR_SLOT_CTRL;
localparam bit [15:0] R_SLOT_STATUS = lmk_reg_pkg::ADDR_SLOT_STATUS;
localparam bit [15:0] R_SLOT_FLAGS = lmk_reg_pkg::ADDR_SLOT_FLAGS;

localparam bit [1:0] RESP_OKAY = lmk_reg_pkg::RESP_OKAY;
localparam bit [1:0] RESP_SLVERR = lmk_reg_pkg::RESP_SLVERR;
