// Register file of the units behind the register block, outside the slot windows.
module lmk_csr_regs
  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Access executed in this cycle
    input  logic            write_i,
    input  logic            read_i,
    input  reg_addr_t       addr_i,
    input  reg_data_t       wdata_i,
    input  logic      [3:0] wstrb_i,
    output logic            error_o,
    output reg_data_t       rdata_o,

    // Units
    output fe_cfg_t                     fe_cfg_o,
    output dfe_cfg_t      [NUM_ANT-1:0] dfe_cfg_o,
    input  dfe_status_t   [NUM_ANT-1:0] dfe_status_i,
    output sched_cfg_t                  sched_cfg_o,
    input  sched_status_t               sched_status_i,
    output tbase_cfg_t                  tbase_cfg_o,
    input  tbase_status_t               tbase_status_i,
    output rec_cfg_t                    rec_cfg_o,
    input  rec_status_t                 rec_status_i,
    output aid_cfg_t                    aid_cfg_o,
    input  aid_status_t                 aid_status_i,
    output aid_clear_t                  aid_clear_o,

    // Staging contents for a commit
    output ctx_rate_a_t rate_a_o,
    output ctx_rate_b_t rate_b_o,
    output ctx_mode_t   mode_o,

    // Interrupts
    input  logic [IRQ_SOURCES-1:0] irq_set_i,
    output logic [    NUM_IRQ-1:0] irq_o
);

  `include "lmk_assert.svh"

  // TABLES
  typedef struct packed {
    reg_addr_t addr;
    reg_data_t mask;   // bits that are stored
    reg_data_t reset;
  } rw_entry_t;

  typedef enum int unsigned {
    RW_FE_CTRL,
    RW_IRQ_ENABLE,
    RW_SCRUB_CTRL,
    RW_RATE_CARR,
    RW_RATE_CODE,
    RW_RATE_STEPS,
    RW_RATE_TARGET,
    RW_MODE_FIELDS,
    RW_MODE_TARGET,
    RW_TIC_CTRL,
    RW_TIC_PERIOD,
    RW_TIC_FIRST_LO,
    RW_TIC_FIRST_HI,
    RW_PPS_CTRL,
    RW_PPS_TIME_LO,
    RW_PPS_TIME_HI,
    RW_PPS_WIDTH,
    RW_PPS_PERIOD_LO,
    RW_PPS_PERIOD_HI,
    RW_EVENT_CTRL,
    RW_REC_CTRL,
    RW_REC_BASE,
    RW_REC_SIZE,
    RW_REC_RD_INDEX,
    RW_REC_COAL_COUNT,
    RW_REC_COAL_TIMEOUT,
    RW_AID_CTRL,
    RW_COUNT
  } rw_reg_e;

  typedef enum int unsigned {
    DFE_DC_CTRL,
    DFE_GPS_FCW,
    DFE_GLO_FCW,
    DFE_REQ_SHIFT,
    DFE_AGC_CTRL,
    DFE_AGC_LIMITS,
    DFE_AGC_TARGET,
    DFE_AGC_DEADBAND,
    DFE_RW_COUNT
  } dfe_reg_e;

  typedef enum int unsigned {
    NOTCH_BLANK_CTRL,
    NOTCH_BLANK_WINDOW,
    NOTCH_CTRL0,
    NOTCH_FREQ0,
    NOTCH_CTRL1,
    NOTCH_FREQ1,
    NOTCH_RW_COUNT
  } notch_reg_e;

  localparam reg_data_t AllBits = '1;
  localparam reg_data_t TicBits = AllBits << TIC_ALIGN_W;

  function automatic reg_data_t field(input int unsigned lsb, input int unsigned width);
    return ((reg_data_t'(1) << width) - 1) << lsb;
  endfunction

  typedef rw_entry_t [RW_COUNT-1:0] rw_table_t;
  typedef rw_entry_t [DFE_RW_COUNT-1:0] dfe_table_t;
  typedef rw_entry_t [NOTCH_RW_COUNT-1:0] notch_table_t;

  function automatic rw_table_t rw_table();
    rw_table = '0;
    rw_table[RW_FE_CTRL].addr = ADDR_FE_CTRL;
    rw_table[RW_FE_CTRL].mask = field(FE_CTRL_ANT_ENABLE_LSB, FE_CTRL_ANT_ENABLE_W) |
        field(FE_CTRL_MASTER_LSB, FE_CTRL_MASTER_W);
    rw_table[RW_FE_CTRL].reset = FE_CTRL_RESET;
    rw_table[RW_IRQ_ENABLE] = '{ADDR_IRQ_ENABLE, IRQ_VALID_BITS, IRQ_ENABLE_RESET};
    rw_table[RW_SCRUB_CTRL].addr = ADDR_SCRUB_CTRL;
    rw_table[RW_SCRUB_CTRL].mask = field(SCRUB_CTRL_ENABLE_LSB, SCRUB_CTRL_ENABLE_W) |
        field(SCRUB_CTRL_INTERVAL_LSB, SCRUB_CTRL_INTERVAL_W);
    rw_table[RW_SCRUB_CTRL].reset = SCRUB_CTRL_RESET;
    rw_table[RW_RATE_CARR] = '{ADDR_RATE_CARR, AllBits, RATE_CARR_RESET};
    rw_table[RW_RATE_CODE] = '{ADDR_RATE_CODE, AllBits, RATE_CODE_RESET};
    rw_table[RW_RATE_STEPS] = '{ADDR_RATE_STEPS, AllBits, RATE_STEPS_RESET};
    rw_table[RW_RATE_TARGET] = '{ADDR_RATE_TARGET, AllBits, RATE_TARGET_RESET};
    rw_table[RW_MODE_FIELDS].addr = ADDR_MODE_FIELDS;
    rw_table[RW_MODE_FIELDS].mask = field(MODE_FIELDS_PROFILE_LSB, MODE_FIELDS_PROFILE_W) |
        field(MODE_FIELDS_WIPE_LSB, MODE_FIELDS_WIPE_W) |
        field(MODE_FIELDS_PARTIAL_LSB, MODE_FIELDS_PARTIAL_W) |
        field(MODE_FIELDS_SPACING_LSB, MODE_FIELDS_SPACING_W) |
        field(MODE_FIELDS_INT_LEN_LSB, MODE_FIELDS_INT_LEN_W) |
        field(MODE_FIELDS_MS_IN_BIT_LSB, MODE_FIELDS_MS_IN_BIT_W) |
        field(MODE_FIELDS_ALIGN_LSB, MODE_FIELDS_ALIGN_W);
    rw_table[RW_MODE_FIELDS].reset = MODE_FIELDS_RESET;
    rw_table[RW_MODE_TARGET] = '{ADDR_MODE_TARGET, AllBits, MODE_TARGET_RESET};
    rw_table[RW_TIC_CTRL] = '{
        ADDR_TIC_CTRL,
        field(TIC_CTRL_PERIODIC_LSB, TIC_CTRL_PERIODIC_W),
        TIC_CTRL_RESET
    };
    rw_table[RW_TIC_PERIOD] = '{ADDR_TIC_PERIOD, TicBits, TIC_PERIOD_RESET};
    rw_table[RW_TIC_FIRST_LO] = '{ADDR_TIC_FIRST_LO, TicBits, TIC_FIRST_LO_RESET};
    rw_table[RW_TIC_FIRST_HI] = '{ADDR_TIC_FIRST_HI, AllBits, TIC_FIRST_HI_RESET};
    rw_table[RW_PPS_CTRL] = '{
        ADDR_PPS_CTRL,
        field(PPS_CTRL_ENABLE_LSB, PPS_CTRL_ENABLE_W),
        PPS_CTRL_RESET
    };
    rw_table[RW_PPS_TIME_LO] = '{ADDR_PPS_TIME_LO, AllBits, PPS_TIME_LO_RESET};
    rw_table[RW_PPS_TIME_HI] = '{ADDR_PPS_TIME_HI, AllBits, PPS_TIME_HI_RESET};
    rw_table[RW_PPS_WIDTH] = '{ADDR_PPS_WIDTH, AllBits, PPS_WIDTH_RESET};
    rw_table[RW_PPS_PERIOD_LO] = '{ADDR_PPS_PERIOD_LO, AllBits, PPS_PERIOD_LO_RESET};
    rw_table[RW_PPS_PERIOD_HI] = '{ADDR_PPS_PERIOD_HI, AllBits, PPS_PERIOD_HI_RESET};
    rw_table[RW_EVENT_CTRL].addr = ADDR_EVENT_CTRL;
    rw_table[RW_EVENT_CTRL].mask = field(EVENT_CTRL_ENABLE_LSB, EVENT_CTRL_ENABLE_W) | field(
        EVENT_CTRL_EDGE0_LSB, EVENT_CTRL_EDGE0_W) | field(EVENT_CTRL_EDGE1_LSB, EVENT_CTRL_EDGE1_W);
    rw_table[RW_EVENT_CTRL].reset = EVENT_CTRL_RESET;
    rw_table[RW_REC_CTRL] = '{
        ADDR_REC_CTRL,
        field(REC_CTRL_ENABLE_LSB, REC_CTRL_ENABLE_W),
        REC_CTRL_RESET
    };
    rw_table[RW_REC_BASE] = '{
        ADDR_REC_BASE,
        field(REC_BASE_ADDR_LSB, REC_BASE_ADDR_W),
        REC_BASE_RESET
    };
    rw_table[RW_REC_SIZE] = '{
        ADDR_REC_SIZE,
        field(REC_SIZE_VALUE_LSB, REC_SIZE_VALUE_W),
        REC_SIZE_RESET
    };
    rw_table[RW_REC_RD_INDEX] = '{
        ADDR_REC_RD_INDEX,
        field(REC_RD_INDEX_VALUE_LSB, REC_RD_INDEX_VALUE_W),
        REC_RD_INDEX_RESET
    };
    rw_table[RW_REC_COAL_COUNT] = '{
        ADDR_REC_COAL_COUNT,
        field(REC_COAL_COUNT_VALUE_LSB, REC_COAL_COUNT_VALUE_W),
        REC_COAL_COUNT_RESET
    };
    rw_table[RW_REC_COAL_TIMEOUT] = '{ADDR_REC_COAL_TIMEOUT, AllBits, REC_COAL_TIMEOUT_RESET};
    rw_table[RW_AID_CTRL] = '{
        ADDR_AID_CTRL,
        field(AID_CTRL_MAX_AGE_LSB, AID_CTRL_MAX_AGE_W),
        AID_CTRL_RESET
    };
  endfunction

  // Addresses are offsets in the block of one antenna
  function automatic dfe_table_t dfe_table();
    dfe_table = '0;
    dfe_table[DFE_DC_CTRL] = '{
        ADDR_DFE_DC_CTRL,
        field(DFE_DC_CTRL_SHIFT_LSB, DFE_DC_CTRL_SHIFT_W),
        DFE_DC_CTRL_RESET
    };
    dfe_table[DFE_GPS_FCW] = '{ADDR_DFE_GPS_FCW, AllBits, DFE_GPS_FCW_RESET};
    dfe_table[DFE_GLO_FCW] = '{ADDR_DFE_GLO_FCW, AllBits, DFE_GLO_FCW_RESET};
    dfe_table[DFE_REQ_SHIFT].addr = ADDR_DFE_REQ_SHIFT;
    dfe_table[DFE_REQ_SHIFT].mask = field(DFE_REQ_SHIFT_GPS_LSB, DFE_REQ_SHIFT_GPS_W) |
        field(DFE_REQ_SHIFT_GLO_LSB, DFE_REQ_SHIFT_GLO_W);
    dfe_table[DFE_REQ_SHIFT].reset = DFE_REQ_SHIFT_RESET;
    dfe_table[DFE_AGC_CTRL].addr = ADDR_DFE_AGC_CTRL;
    dfe_table[DFE_AGC_CTRL].mask = field(DFE_AGC_CTRL_MANUAL_LSB, DFE_AGC_CTRL_MANUAL_W) |
        field(DFE_AGC_CTRL_GAIN_LSB, DFE_AGC_CTRL_GAIN_W) |
        field(DFE_AGC_CTRL_WINDOW_LSB, DFE_AGC_CTRL_WINDOW_W);
    dfe_table[DFE_AGC_CTRL].reset = DFE_AGC_CTRL_RESET;
    dfe_table[DFE_AGC_LIMITS].addr = ADDR_DFE_AGC_LIMITS;
    dfe_table[DFE_AGC_LIMITS].mask = field(DFE_AGC_LIMITS_MIN_LSB, DFE_AGC_LIMITS_MIN_W) |
        field(DFE_AGC_LIMITS_MAX_LSB, DFE_AGC_LIMITS_MAX_W);
    dfe_table[DFE_AGC_LIMITS].reset = DFE_AGC_LIMITS_RESET;
    dfe_table[DFE_AGC_TARGET] = '{
        ADDR_DFE_AGC_TARGET,
        field(DFE_AGC_TARGET_VALUE_LSB, DFE_AGC_TARGET_VALUE_W),
        DFE_AGC_TARGET_RESET
    };
    dfe_table[DFE_AGC_DEADBAND] = '{
        ADDR_DFE_AGC_DEADBAND,
        field(DFE_AGC_DEADBAND_VALUE_LSB, DFE_AGC_DEADBAND_VALUE_W),
        DFE_AGC_DEADBAND_RESET
    };
  endfunction

  localparam reg_data_t NotchCtrlBits = field(NOTCH_CTRL_MODE_LSB, NOTCH_CTRL_MODE_W) |
      field(NOTCH_CTRL_RADIUS_LSB, NOTCH_CTRL_RADIUS_W) |
      field(NOTCH_CTRL_STEP_LSB, NOTCH_CTRL_STEP_W) |
      field(NOTCH_CTRL_ENGAGE_LSB, NOTCH_CTRL_ENGAGE_W) |
      field(NOTCH_CTRL_RELEASE_LSB, NOTCH_CTRL_RELEASE_W);

  // Offsets in the block of one antenna, moved to the block of the given antenna
  function automatic notch_table_t notch_table(input reg_addr_t base);
    notch_table = '0;
    notch_table[NOTCH_BLANK_CTRL].addr = base + ADDR_BLANK_CTRL;
    notch_table[NOTCH_BLANK_CTRL].mask = field(BLANK_CTRL_ENABLE_LSB, BLANK_CTRL_ENABLE_W) |
        field(BLANK_CTRL_THRESHOLD_LSB, BLANK_CTRL_THRESHOLD_W) |
        field(BLANK_CTRL_PRE_LSB, BLANK_CTRL_PRE_W) | field(BLANK_CTRL_POST_LSB, BLANK_CTRL_POST_W);
    notch_table[NOTCH_BLANK_CTRL].reset = BLANK_CTRL_RESET;
    notch_table[NOTCH_BLANK_WINDOW] = '{
        base + ADDR_BLANK_WINDOW,
        field(BLANK_WINDOW_WINDOW_LSB, BLANK_WINDOW_WINDOW_W),
        BLANK_WINDOW_RESET
    };
    notch_table[NOTCH_CTRL0] = '{base + ADDR_NOTCH_CTRL0, NotchCtrlBits, NOTCH_CTRL0_RESET};
    notch_table[NOTCH_FREQ0] = '{base + ADDR_NOTCH_FREQ0, AllBits, NOTCH_FREQ0_RESET};
    notch_table[NOTCH_CTRL1] = '{base + ADDR_NOTCH_CTRL1, NotchCtrlBits, NOTCH_CTRL1_RESET};
    notch_table[NOTCH_FREQ1] = '{base + ADDR_NOTCH_FREQ1, AllBits, NOTCH_FREQ1_RESET};
  endfunction

  function automatic reg_addr_t notch_address(input reg_addr_t antenna, input reg_addr_t offset);
    return NOTCH_BASE + antenna * NOTCH_STRIDE + offset;
  endfunction

  function automatic reg_addr_t dfe_address(input reg_addr_t antenna, input reg_addr_t offset);
    return DFE_BASE + antenna * DFE_STRIDE + offset;
  endfunction

  // REGISTER FILE
  // Entries 0 to RW_COUNT - 1 are the global registers, then DFE_RW_COUNT per antenna.
  localparam int unsigned FileCount = RW_COUNT + NUM_ANT * DFE_RW_COUNT;

  reg_data_t                                   wdata_lanes;  // disabled lanes read as zero
  logic      [FileCount-1:0]                   file_hit;
  reg_data_t [FileCount-1:0]                   file_merged;
  reg_data_t [FileCount-1:0]                   file_q;
  reg_data_t                                   file_rdata;
  reg_data_t [ RW_COUNT-1:0]                   rw_q;
  reg_data_t [  NUM_ANT-1:0][DFE_RW_COUNT-1:0] dfe_q;
  logic                                        write_refused;

  lmk_csr_file #(
      .entry_t     (rw_entry_t),
      .COUNT       (RW_COUNT),
      .ENTRIES     (rw_table()),
      .BANKS       (NUM_ANT),
      .BANK_COUNT  (DFE_RW_COUNT),
      .BANK_ENTRIES(dfe_table()),
      .BANK_BASE   (DFE_BASE),
      .BANK_STRIDE (DFE_STRIDE)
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

  assign rw_q  = file_q[RW_COUNT-1:0];
  assign dfe_q = file_q[FileCount-1:RW_COUNT];

  // Interference registers: antenna 0 as single registers, the other antennas as banks, so that
  // every antenna's block sits at one index stride
  localparam int unsigned NotchCount = NUM_ANT * NOTCH_RW_COUNT;

  logic      [NotchCount-1:0]                     notch_hit;
  reg_data_t [NotchCount-1:0]                     notch_merged;
  reg_data_t [NotchCount-1:0]                     notch_file_q;
  reg_data_t                                      notch_rdata;
  reg_data_t                                      notch_lanes;
  reg_data_t [   NUM_ANT-1:0][NOTCH_RW_COUNT-1:0] notch_q;

  lmk_csr_file #(
      .entry_t     (rw_entry_t),
      .COUNT       (NOTCH_RW_COUNT),
      .ENTRIES     (notch_table(NOTCH_BASE)),
      .BANKS       (NOTCH_COUNT - 1),
      .BANK_COUNT  (NOTCH_RW_COUNT),
      .BANK_ENTRIES(notch_table('0)),
      .BANK_BASE   (NOTCH_BASE + NOTCH_STRIDE),
      .BANK_STRIDE (NOTCH_STRIDE)
  ) u_notch_file (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i),
      .addr_i  (addr_i),
      .wdata_i (wdata_i),
      .wstrb_i (wstrb_i),
      .refuse_i(1'b0),
      .lanes_o (notch_lanes),
      .hit_o   (notch_hit),
      .merged_o(notch_merged),
      .rdata_o (notch_rdata),
      .q_o     (notch_file_q)
  );

  assign notch_q = notch_file_q;

  logic unused_notch;
  assign unused_notch = ^{notch_lanes, notch_merged};

  // Minimum values are checked after the byte lanes are merged, and no other register needs the
  // merged contents
  logic unused_merged;

  assign unused_merged = ^file_merged;
  assign write_refused =
      (file_hit[RW_TIC_PERIOD] && file_merged[RW_TIC_PERIOD] < TIC_PERIOD_MIN)
      || (file_hit[RW_REC_SIZE] && file_merged[RW_REC_SIZE] < REC_SIZE_MIN);

  // W1C AND COMMAND DECODE
  logic hit_irq_status;
  logic hit_strobe_err;
  logic hit_aid_taken;
  logic hit_aid_drop_a;
  logic hit_aid_drop_b;
  logic hit_aid_drop_c;
  logic hit_aid_clear;  // counters that any write clears

  assign hit_irq_status = addr_i == ADDR_IRQ_STATUS;
  assign hit_strobe_err = addr_i == ADDR_STROBE_ERR;
  assign hit_aid_taken  = addr_i == ADDR_AID_TAKEN;
  assign hit_aid_drop_a = addr_i == ADDR_AID_DROP_A;
  assign hit_aid_drop_b = addr_i == ADDR_AID_DROP_B;
  assign hit_aid_drop_c = addr_i == ADDR_AID_DROP_C;
  assign hit_aid_clear  = hit_aid_taken || hit_aid_drop_a || hit_aid_drop_b || hit_aid_drop_c;

  // READ-ONLY SOURCES
  localparam reg_addr_t NotchTrack[NOTCH_SECTIONS] = '{ADDR_NOTCH_TRACK0, ADDR_NOTCH_TRACK1};
  localparam reg_addr_t NotchPower[NOTCH_SECTIONS] = '{ADDR_NOTCH_POWER0, ADDR_NOTCH_POWER1};

  logic                        ro_hit;
  reg_data_t                   ro_data;
  reg_data_t                   sample_hi_q;

  logic      [IRQ_SOURCES-1:0] irq_status;
  logic      [    NUM_ANT-1:0] strobe_error;

  always_comb begin
    for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
      strobe_error[antenna] = dfe_status_i[antenna].strobe_error;
    end
  end

  always_comb begin
    ro_hit  = 1'b1;
    ro_data = '0;
    unique case (addr_i)
      ADDR_ID: ro_data = ID_VALUE;
      ADDR_VERSION: ro_data = VERSION_VALUE;
      ADDR_STATUS: begin
        ro_data[STATUS_INIT_DONE_LSB]   = sched_status_i.init_done;
        ro_data[STATUS_REC_STOPPED_LSB] = rec_status_i.stopped;
        ro_data[STATUS_REC_IDLE_LSB]    = rec_status_i.idle;
      end
      ADDR_IRQ_LINES: ro_data[IRQ_LINES_LINE_LSB+:IRQ_LINES_LINE_W] = irq_o;
      ADDR_CTX_CORRECTED: ro_data[COUNTER_VALUE_LSB+:COUNTER_VALUE_W] = sched_status_i.corrected;
      ADDR_CTX_UNCORRECTED:
      ro_data[COUNTER_VALUE_LSB+:COUNTER_VALUE_W] = sched_status_i.uncorrected;
      ADDR_LATE_UPDATES: ro_data[COUNTER_VALUE_LSB+:COUNTER_VALUE_W] = sched_status_i.late;
      ADDR_RING_OVERRUNS: ro_data[COUNTER_VALUE_LSB+:COUNTER_VALUE_W] = sched_status_i.overruns;
      ADDR_GPS_BLOCK: ro_data[BLOCK_INDEX_LSB+:BLOCK_INDEX_W] = sched_status_i.gps_block;
      ADDR_GLO_BLOCK: ro_data[BLOCK_INDEX_LSB+:BLOCK_INDEX_W] = sched_status_i.glo_block;
      ADDR_SAMPLE_LO: ro_data = tbase_status_i.sample[REG_DATA_W-1:0];
      ADDR_SAMPLE_HI: ro_data = sample_hi_q;
      ADDR_TIC_NUMBER:
      ro_data[TIC_NUMBER_VALUE_LSB+:TIC_NUMBER_VALUE_W] = tbase_status_i.tic_number;
      ADDR_TIC_SKIPPED:
      ro_data[TIC_SKIPPED_COUNT_LSB+:TIC_SKIPPED_COUNT_W] = tbase_status_i.tic_skipped;
      ADDR_EVENT0_MISSED:
      ro_data[EVENT_MISSED_COUNT_LSB+:EVENT_MISSED_COUNT_W] = tbase_status_i.event_missed[0];
      ADDR_EVENT1_MISSED:
      ro_data[EVENT_MISSED_COUNT_LSB+:EVENT_MISSED_COUNT_W] = tbase_status_i.event_missed[1];
      ADDR_REC_WR_INDEX:
      ro_data[REC_WR_INDEX_VALUE_LSB+:REC_WR_INDEX_VALUE_W] = rec_status_i.wr_index;
      ADDR_REC_STATUS: begin
        ro_data[REC_STATUS_STOPPED_LSB] = rec_status_i.stopped;
        ro_data[REC_STATUS_IDLE_LSB]    = rec_status_i.idle;
      end
      ADDR_REC_NEXT_SEQ: ro_data = rec_status_i.next_seq;
      ADDR_AID_STATUS: begin
        ro_data[AID_STATUS_LEVEL_LSB+:AID_STATUS_LEVEL_W] = aid_status_i.level;
        ro_data[AID_STATUS_READY_LSB] = aid_status_i.ready;
      end
      ADDR_AID_TAKEN: ro_data = aid_status_i.taken;
      ADDR_AID_DROP_A: begin
        ro_data[AID_DROP_A_RANGE_LSB+:AID_DROP_A_RANGE_W] = aid_status_i.drop_range;
        ro_data[AID_DROP_A_IDLE_LSB+:AID_DROP_A_IDLE_W] = aid_status_i.drop_idle;
      end
      ADDR_AID_DROP_B: begin
        ro_data[AID_DROP_B_SOFT_LSB+:AID_DROP_B_SOFT_W] = aid_status_i.drop_soft;
        ro_data[AID_DROP_B_GEN_LSB+:AID_DROP_B_GEN_W] = aid_status_i.drop_gen;
      end
      ADDR_AID_DROP_C: ro_data[AID_DROP_C_FRAME_LSB+:AID_DROP_C_FRAME_W] = aid_status_i.drop_frame;
      default: ro_hit = 1'b0;
    endcase

    for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
      for (int bin = 0; bin < HIST_BINS; bin++) begin
        if (addr_i == dfe_address(
                reg_addr_t'(antenna), ADDR_DFE_HIST0 + reg_addr_t'(4 * bin)
            )) begin
          ro_hit = 1'b1;
          ro_data[DFE_HIST_COUNT_LSB+:DFE_HIST_COUNT_W] = dfe_status_i[antenna].hist[bin];
        end
      end
      if (addr_i == dfe_address(reg_addr_t'(antenna), ADDR_DFE_GAIN)) begin
        ro_hit = 1'b1;
        ro_data[DFE_GAIN_VALUE_LSB+:DFE_GAIN_VALUE_W] = dfe_status_i[antenna].gain;
      end
      if (addr_i == notch_address(reg_addr_t'(antenna), ADDR_BLANK_COUNT)) begin
        ro_hit = 1'b1;
        ro_data[BLANK_COUNT_COUNT_LSB+:BLANK_COUNT_COUNT_W] = dfe_status_i[antenna].blank_count;
      end
      if (addr_i == notch_address(reg_addr_t'(antenna), ADDR_NOTCH_STATUS)) begin
        ro_hit = 1'b1;
        for (int section = 0; section < NOTCH_SECTIONS; section++) begin
          ro_data[NOTCH_STATUS_ENGAGED_LSB+section] = dfe_status_i[antenna].notch[section].engaged;
        end
      end
      for (int section = 0; section < NOTCH_SECTIONS; section++) begin
        if (addr_i == notch_address(reg_addr_t'(antenna), NotchTrack[section])) begin
          ro_hit  = 1'b1;
          ro_data = dfe_status_i[antenna].notch[section].freq;
        end
        if (addr_i == notch_address(reg_addr_t'(antenna), NotchPower[section])) begin
          ro_hit = 1'b1;
          ro_data[NOTCH_POWER_VALUE_LSB+:NOTCH_POWER_VALUE_W] =
              dfe_status_i[antenna].notch[section].power;
        end
      end
    end

    for (int kind = 0; kind < REC_DROPS_COUNT; kind++) begin
      if (addr_i == REC_DROPS_BASE + reg_addr_t'(kind) * REC_DROPS_STRIDE) begin
        ro_hit = 1'b1;
        ro_data[REC_DROPS_VALUE_LSB+:REC_DROPS_VALUE_W] = rec_status_i.drops[kind];
      end
    end
  end

  // READ DATA AND RESPONSE
  logic rw_any_hit;

  assign rw_any_hit = |file_hit || |notch_hit;

  always_comb begin
    rdata_o = ro_data | file_rdata | notch_rdata;
    if (hit_irq_status) begin
      rdata_o = REG_DATA_W'(irq_status);
    end
    if (hit_strobe_err) begin
      rdata_o = REG_DATA_W'(strobe_error);
    end
  end

  always_comb begin
    if (write_i) begin
      error_o = !(rw_any_hit || hit_irq_status || hit_strobe_err || hit_aid_clear)
          || write_refused;
    end else begin
      error_o = !(rw_any_hit || hit_irq_status || hit_strobe_err || ro_hit);
    end
  end

  // PULSES AND CAPTURES
  logic [    NUM_ANT-1:0] strobe_clear_q;
  logic                   tic_request_q;
  logic                   rec_restart_q;
  aid_clear_t             aid_clear_q;
  logic [    NUM_ANT-1:0] strobe_error_q;
  logic [IRQ_SOURCES-1:0] irq_clear;
  logic [IRQ_SOURCES-1:0] irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_clear_q <= '0;
      tic_request_q  <= 1'b0;
      rec_restart_q  <= 1'b0;
      aid_clear_q    <= '0;
      sample_hi_q    <= '0;
      strobe_error_q <= '0;
    end else begin
      strobe_clear_q <= (write_i && hit_strobe_err)
                      ? wdata_lanes[STROBE_ERR_ANT_LSB+:STROBE_ERR_ANT_W] : '0;
      tic_request_q <= write_i && file_hit[RW_TIC_CTRL] && wdata_lanes[TIC_CTRL_REQUEST_LSB];
      rec_restart_q <= write_i && file_hit[RW_REC_CTRL] && wdata_lanes[REC_CTRL_RESTART_LSB];
      aid_clear_q.taken  <= write_i && hit_aid_taken;
      aid_clear_q.drop_a <= write_i && hit_aid_drop_a;
      aid_clear_q.drop_b <= write_i && hit_aid_drop_b;
      aid_clear_q.drop_c <= write_i && hit_aid_drop_c;
      strobe_error_q <= strobe_error;
      if (read_i && addr_i == ADDR_SAMPLE_LO) begin
        sample_hi_q <= tbase_status_i.sample[TIME_W-1:REG_DATA_W];
      end
    end
  end

  // INTERRUPTS
  // The strobe interrupt is raised here on a new mismatch of any antenna, so its input is unused.
  always_comb begin
    irq_set = irq_set_i;
    irq_set[IRQ_STROBE_LSB] = |(strobe_error & ~strobe_error_q);
    for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
      irq_set[IRQ_NOTCH_LSB] |= dfe_status_i[antenna].notch_engage;
    end
  end

  assign irq_clear = (write_i && hit_irq_status) ? wdata_lanes[IRQ_SOURCES-1:0] : '0;

  lmk_csr_irq u_irq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .set_i   (irq_set),
      .clear_i (irq_clear),
      .enable_i(rw_q[RW_IRQ_ENABLE][IRQ_SOURCES-1:0]),
      .status_o(irq_status),
      .irq_o   (irq_o)
  );

  // CONFIGURATION OUTPUTS
  always_comb begin
    fe_cfg_o.ant_enable         = rw_q[RW_FE_CTRL][FE_CTRL_ANT_ENABLE_LSB+:FE_CTRL_ANT_ENABLE_W];
    fe_cfg_o.master             = rw_q[RW_FE_CTRL][FE_CTRL_MASTER_LSB+:FE_CTRL_MASTER_W];
    fe_cfg_o.strobe_error_clear = strobe_clear_q;

    for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
      dfe_cfg_o[antenna].dc_shift =
          dfe_q[antenna][DFE_DC_CTRL][DFE_DC_CTRL_SHIFT_LSB+:DFE_DC_CTRL_SHIFT_W];
      dfe_cfg_o[antenna].gps_fcw = dfe_q[antenna][DFE_GPS_FCW];
      dfe_cfg_o[antenna].glo_fcw = dfe_q[antenna][DFE_GLO_FCW];
      dfe_cfg_o[antenna].gps_shift =
          dfe_q[antenna][DFE_REQ_SHIFT][DFE_REQ_SHIFT_GPS_LSB+:DFE_REQ_SHIFT_GPS_W];
      dfe_cfg_o[antenna].glo_shift =
          dfe_q[antenna][DFE_REQ_SHIFT][DFE_REQ_SHIFT_GLO_LSB+:DFE_REQ_SHIFT_GLO_W];
      dfe_cfg_o[antenna].agc_manual = dfe_q[antenna][DFE_AGC_CTRL][DFE_AGC_CTRL_MANUAL_LSB];
      dfe_cfg_o[antenna].gain_manual =
          dfe_q[antenna][DFE_AGC_CTRL][DFE_AGC_CTRL_GAIN_LSB+:DFE_AGC_CTRL_GAIN_W];
      dfe_cfg_o[antenna].agc_window =
          dfe_q[antenna][DFE_AGC_CTRL][DFE_AGC_CTRL_WINDOW_LSB+:DFE_AGC_CTRL_WINDOW_W];
      dfe_cfg_o[antenna].gain_min =
          dfe_q[antenna][DFE_AGC_LIMITS][DFE_AGC_LIMITS_MIN_LSB+:DFE_AGC_LIMITS_MIN_W];
      dfe_cfg_o[antenna].gain_max =
          dfe_q[antenna][DFE_AGC_LIMITS][DFE_AGC_LIMITS_MAX_LSB+:DFE_AGC_LIMITS_MAX_W];
      dfe_cfg_o[antenna].agc_target =
          dfe_q[antenna][DFE_AGC_TARGET][DFE_AGC_TARGET_VALUE_LSB+:DFE_AGC_TARGET_VALUE_W];
      dfe_cfg_o[antenna].agc_deadband =
          dfe_q[antenna][DFE_AGC_DEADBAND][DFE_AGC_DEADBAND_VALUE_LSB+:DFE_AGC_DEADBAND_VALUE_W];
      dfe_cfg_o[antenna].blank_enable = notch_q[antenna][NOTCH_BLANK_CTRL][BLANK_CTRL_ENABLE_LSB];
      dfe_cfg_o[antenna].blank_threshold =
          notch_q[antenna][NOTCH_BLANK_CTRL][BLANK_CTRL_THRESHOLD_LSB+:BLANK_CTRL_THRESHOLD_W];
      dfe_cfg_o[antenna].blank_pre =
          notch_q[antenna][NOTCH_BLANK_CTRL][BLANK_CTRL_PRE_LSB+:BLANK_CTRL_PRE_W];
      dfe_cfg_o[antenna].blank_post =
          notch_q[antenna][NOTCH_BLANK_CTRL][BLANK_CTRL_POST_LSB+:BLANK_CTRL_POST_W];
      dfe_cfg_o[antenna].blank_window =
          notch_q[antenna][NOTCH_BLANK_WINDOW][BLANK_WINDOW_WINDOW_LSB+:BLANK_WINDOW_WINDOW_W];
      for (int section = 0; section < NOTCH_SECTIONS; section++) begin
        dfe_cfg_o[antenna].notch[section].mode =
            notch_q[antenna][NOTCH_CTRL0+2*section][NOTCH_CTRL_MODE_LSB+:NOTCH_CTRL_MODE_W];
        dfe_cfg_o[antenna].notch[section].radius =
            notch_q[antenna][NOTCH_CTRL0+2*section][NOTCH_CTRL_RADIUS_LSB+:NOTCH_CTRL_RADIUS_W];
        dfe_cfg_o[antenna].notch[section].step =
            notch_q[antenna][NOTCH_CTRL0+2*section][NOTCH_CTRL_STEP_LSB+:NOTCH_CTRL_STEP_W];
        dfe_cfg_o[antenna].notch[section].engage_shift =
            notch_q[antenna][NOTCH_CTRL0+2*section][NOTCH_CTRL_ENGAGE_LSB+:NOTCH_CTRL_ENGAGE_W];
        dfe_cfg_o[antenna].notch[section].release_shift =
            notch_q[antenna][NOTCH_CTRL0+2*section][NOTCH_CTRL_RELEASE_LSB+:NOTCH_CTRL_RELEASE_W];
        dfe_cfg_o[antenna].notch[section].freq = notch_q[antenna][NOTCH_FREQ0+2*section];
      end
    end

    sched_cfg_o.scrub_enable = rw_q[RW_SCRUB_CTRL][SCRUB_CTRL_ENABLE_LSB];
    sched_cfg_o.scrub_interval =
        rw_q[RW_SCRUB_CTRL][SCRUB_CTRL_INTERVAL_LSB+:SCRUB_CTRL_INTERVAL_W];

    tbase_cfg_o.tic_periodic = rw_q[RW_TIC_CTRL][TIC_CTRL_PERIODIC_LSB];
    tbase_cfg_o.tic_first = {rw_q[RW_TIC_FIRST_HI], rw_q[RW_TIC_FIRST_LO]};
    tbase_cfg_o.tic_period = rw_q[RW_TIC_PERIOD];
    tbase_cfg_o.tic_request = tic_request_q;
    tbase_cfg_o.pps_enable = rw_q[RW_PPS_CTRL][PPS_CTRL_ENABLE_LSB];
    tbase_cfg_o.pps_time = {rw_q[RW_PPS_TIME_HI], rw_q[RW_PPS_TIME_LO]};
    tbase_cfg_o.pps_width = rw_q[RW_PPS_WIDTH];
    tbase_cfg_o.pps_period = {rw_q[RW_PPS_PERIOD_HI], rw_q[RW_PPS_PERIOD_LO]};
    tbase_cfg_o.event_enable = rw_q[RW_EVENT_CTRL][EVENT_CTRL_ENABLE_LSB+:EVENT_CTRL_ENABLE_W];
    tbase_cfg_o.event_edge[0] = rw_q[RW_EVENT_CTRL][EVENT_CTRL_EDGE0_LSB+:EVENT_CTRL_EDGE0_W];
    tbase_cfg_o.event_edge[1] = rw_q[RW_EVENT_CTRL][EVENT_CTRL_EDGE1_LSB+:EVENT_CTRL_EDGE1_W];

    rec_cfg_o.enable = rw_q[RW_REC_CTRL][REC_CTRL_ENABLE_LSB];
    rec_cfg_o.restart = rec_restart_q;
    rec_cfg_o.base = rw_q[RW_REC_BASE];
    rec_cfg_o.size = rw_q[RW_REC_SIZE][REC_SIZE_VALUE_LSB+:REC_SIZE_VALUE_W];
    rec_cfg_o.rd_index = rw_q[RW_REC_RD_INDEX][REC_RD_INDEX_VALUE_LSB+:REC_RD_INDEX_VALUE_W];
    rec_cfg_o.coal_count   =
        rw_q[RW_REC_COAL_COUNT][REC_COAL_COUNT_VALUE_LSB+:REC_COAL_COUNT_VALUE_W];
    rec_cfg_o.coal_timeout = rw_q[RW_REC_COAL_TIMEOUT];

    aid_cfg_o.max_age = rw_q[RW_AID_CTRL][AID_CTRL_MAX_AGE_LSB+:AID_CTRL_MAX_AGE_W];
  end

  assign aid_clear_o = aid_clear_q;

  // STAGING
  always_comb begin
    rate_a_o.code_rate = rw_q[RW_RATE_CODE];
    rate_a_o.carr_rate = rw_q[RW_RATE_CARR];
    rate_b_o.target    = rw_q[RW_RATE_TARGET];
    rate_b_o.code_step = rw_q[RW_RATE_STEPS][RATE_STEPS_CODE_LSB+:RATE_STEPS_CODE_W];
    rate_b_o.carr_step = rw_q[RW_RATE_STEPS][RATE_STEPS_CARR_LSB+:RATE_STEPS_CARR_W];
    mode_o             = {rw_q[RW_MODE_TARGET], rw_q[RW_MODE_FIELDS]};
  end

  // Part of the status bundles is read elsewhere or not at all
  logic unused;
  assign unused = ^{rec_status_i.irq, irq_set_i[IRQ_STROBE_LSB]};

  // ASSERTIONS
  `LMK_ASSERT(a_one_access, !(write_i && read_i), clk_i, rst_ni)
  `LMK_ASSERT(a_one_rw_hit, $onehot0({file_hit, notch_hit, hit_irq_status, hit_strobe_err,
                                      hit_aid_clear}), clk_i, rst_ni)
  `LMK_ASSERT(a_rw_not_ro, !(rw_any_hit && ro_hit), clk_i, rst_ni)
  `LMK_ASSERT(a_tic_period_min, rw_q[RW_TIC_PERIOD] >= TIC_PERIOD_MIN, clk_i, rst_ni)
  `LMK_ASSERT(a_rec_size_min, rw_q[RW_REC_SIZE] >= REC_SIZE_MIN, clk_i, rst_ni)
  `LMK_ASSERT_KNOWN(a_rdata_known, (read_i ? rdata_o : '0), clk_i, rst_ni)
  `LMK_COVER(c_write_refused, write_i && write_refused, clk_i, rst_ni)
  `LMK_COVER(c_sample_capture, read_i && addr_i == ADDR_SAMPLE_LO, clk_i, rst_ni)

endmodule
