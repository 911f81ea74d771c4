// Configuration and status bundles between the register block and the units.
package lmk_cfg_pkg;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;

  // FRONT END
  localparam int unsigned HIST_BINS = 4;
  localparam int unsigned HIST_W = 18;

  // INTERFERENCE MITIGATION
  localparam int unsigned NOTCH_SECTIONS = 2;
  localparam int unsigned NOTCH_POWER_W = 28;
  localparam int unsigned BLANK_COUNT_W = 16;

  // Band-sample mapping: the look-ahead in input samples, the cycles the blanker and the notch
  // sections add, the block completion samples (128b + GLO, 256b + GPS) and the done delay
  localparam int unsigned DFE_LOOKAHEAD = 8;
  localparam int unsigned DFE_PATH_CYCLES = 17;
  localparam int unsigned DFE_GLO_DONE_OFFSET = 139;
  localparam int unsigned DFE_GPS_DONE_OFFSET = 267;
  localparam int unsigned DFE_DONE_DELAY = 26;

  typedef enum logic [1:0] {
    NOTCH_OFF    = 2'd0,
    NOTCH_MANUAL = 2'd1,
    NOTCH_AUTO   = 2'd2
  } notch_mode_e;

  typedef struct packed {
    logic [1:0]  mode;           // notch_mode_e, 3 acts as off
    logic [3:0]  radius;         // pole at 1 - 2^-radius, above 12 taken as 12
    logic [4:0]  step;           // adaptation shift
    logic [4:0]  engage_shift;   // engage at tone power >= input power >> engage_shift
    logic [4:0]  release_shift;  // let go at tone power < input power >> release_shift
    logic [31:0] freq;           // manual frequency word
  } notch_cfg_t;

  typedef struct packed {
    logic [31:0]              freq;     // frequency word in use
    logic [NOTCH_POWER_W-1:0] power;    // tone power estimate
    logic                     engaged;
  } notch_status_t;

  typedef struct packed {
    logic [3:0]          dc_shift;      // 0 = DC removal off
    logic [31:0]         gps_fcw;       // mixer frequency word, cycles per input sample
    logic [31:0]         glo_fcw;
    logic [3:0]          gps_shift;     // requantizer right shift
    logic [3:0]          glo_shift;
    logic                agc_manual;
    logic [GAIN_W-1:0]   gain_manual;
    logic [GAIN_W-1:0]   gain_min;
    logic [GAIN_W-1:0]   gain_max;
    logic [3:0]          agc_window;    // window of 2^(8 + agc_window) master strobes
    logic [HIST_W-1:0]   agc_target;    // wanted count of the top bin over a window
    logic [HIST_W-1:0]   agc_deadband;
    logic                blank_enable;
    logic [4:0]          blank_threshold;
    logic [3:0]          blank_pre;     // samples blanked ahead of a hit, above 8 taken as 8
    logic [7:0]          blank_post;    // samples blanked after a hit
    logic [3:0]          blank_window;  // count window of 2^(8 + blank_window) strobes
    notch_cfg_t [NOTCH_SECTIONS-1:0] notch;
  } dfe_cfg_t;

  typedef struct packed {
    logic [HIST_BINS-1:0][HIST_W-1:0] hist;   // last complete window
    logic [GAIN_W-1:0]                gain;
    logic                             strobe_error;  // sticky until cleared
    logic [BLANK_COUNT_W-1:0]         blank_count;   // last complete window
    notch_status_t [NOTCH_SECTIONS-1:0] notch;
    logic                             notch_engage;  // one-cycle pulse, a section engaged
  } dfe_status_t;

  typedef struct packed {
    logic [NUM_ANT-1:0]  ant_enable;
    logic [ANT_W-1:0]    master;
    logic [NUM_ANT-1:0]  strobe_error_clear;  // one-cycle pulses, one per antenna
  } fe_cfg_t;

  // SCHEDULER
  typedef struct packed {
    logic        scrub_enable;
    logic [15:0] scrub_interval;   // cycles between scrub accesses
  } sched_cfg_t;

  typedef struct packed {
    logic [BLOCK_W-1:0] gps_block;   // newest complete block of each band
    logic [BLOCK_W-1:0] glo_block;
    logic               init_done;   // context memory initialized
    logic [15:0]        corrected;   // single-bit errors corrected, saturating
    logic [15:0]        uncorrected; // double-bit errors, saturating
    logic [15:0]        late;        // late updates dropped, saturating
    logic [15:0]        overruns;    // ring overruns, saturating
  } sched_status_t;

  // HOST ACCESS TO SLOTS
  typedef enum logic [2:0] {
    SLOT_OP_READ        = 3'd0,
    SLOT_OP_WRITE       = 3'd1,
    SLOT_OP_ARM         = 3'd2,
    SLOT_OP_DISABLE     = 3'd3,
    SLOT_OP_COMMIT_RATE = 3'd4,
    SLOT_OP_COMMIT_MODE = 3'd5
  } slot_op_e;

  typedef struct packed {
    logic                  valid;
    slot_op_e              op;
    logic [SLOT_W-1:0]     slot;
    logic [CTX_ADDR_W-1:0] word;
    logic                  hi;       // upper half of the word
    logic [31:0]           wdata;
    logic [3:0]            strb;
    ctx_rate_a_t           rate_a;   // staging contents for a commit
    ctx_rate_b_t           rate_b;
    ctx_mode_t             mode;
  } slot_req_t;

  typedef struct packed {
    logic        valid;    // one-cycle pulse, the request has taken effect
    logic        error;    // refused
    logic [31:0] rdata;
  } slot_rsp_t;

  typedef struct packed {
    slot_state_e        state;
    logic [GEN_W-1:0]   generation;
    logic               rate_pending;
    logic               mode_pending;
    logic               start_missed;   // sticky flags from here on
    logic               rate_late;
    logic               mode_late;
    logic               refused;
    logic               fault;
    logic               resync;
  } slot_status_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [5:0]        clear;   // W1C mask of the sticky flags, in slot_status_t order
    logic              valid;
  } slot_clear_t;

  // TIMEBASE
  typedef struct packed {
    logic               tic_periodic;
    logic [TIME_W-1:0]  tic_first;     // input sample of the first periodic TIC
    logic [31:0]        tic_period;    // input samples, a multiple of 4, at least 40,000
    logic               tic_request;   // one-cycle pulse, software TIC
    logic               pps_enable;
    logic [TIME_W-1:0]  pps_time;      // cycle time of the first edge
    logic [31:0]        pps_width;     // cycles
    logic [TIME_W-1:0]  pps_period;    // cycle time units
    logic [NUM_EVENT-1:0]      event_enable;
    logic [NUM_EVENT-1:0][1:0] event_edge;  // 1 rising, 2 falling, 3 both
  } tbase_cfg_t;

  typedef struct packed {
    logic [TIME_W-1:0]  sample;        // input sample counter
    logic [15:0]        tic_number;    // last TIC closed
    logic [15:0]        tic_skipped;   // saturating
    logic [NUM_EVENT-1:0][15:0] event_missed;
  } tbase_status_t;

  // RECORDS
  typedef struct packed {
    logic               enable;
    logic               restart;       // one-cycle pulse
    logic [31:0]        base;          // 64-byte aligned
    logic [15:0]        size;          // records in the ring, at least 2
    logic [15:0]        rd_index;      // software read index
    logic [15:0]        coal_count;    // raise the record interrupt after this many records
    logic [31:0]        coal_timeout;  // or this many cycles after the oldest unreported one
  } rec_cfg_t;

  typedef struct packed {
    logic [15:0]                   wr_index;
    logic                          stopped;      // halted by an error response
    logic                          idle;         // no burst outstanding
    logic [lmk_rec_pkg::REC_TYPES-1:0][15:0] drops;  // per record type, saturating
    logic [31:0]                   next_seq;     // next sequence number
    logic                          irq;          // coalesced record interrupt request
  } rec_status_t;

  // SLOT WINDOW REGISTERS SERVED BY THE LOOPS AND BIT SYNCHRONIZATION
  // Valid is held until ready. The unit answers each accepted request with one response pulse.
  typedef struct packed {
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    logic [3:0]         word;     // register index in the unit's part of the slot window
    logic               write;
    logic [31:0]        wdata;
  } unit_req_t;

  typedef struct packed {
    logic               valid;
    logic               error;
    logic [31:0]        rdata;
  } unit_rsp_t;

  // AIDING INTAKE
  typedef struct packed {
    logic [15:0] max_age;   // ms
  } aid_cfg_t;

  typedef struct packed {
    logic [AID_LEVEL_W-1:0] level;
    logic                   ready;
    logic [31:0]            taken;
    logic [15:0]            drop_range;
    logic [15:0]            drop_idle;
    logic [15:0]            drop_soft;
    logic [15:0]            drop_gen;
    logic [15:0]            drop_frame;
  } aid_status_t;

  // One-cycle pulses from a write of the counter registers
  typedef struct packed {
    logic taken;
    logic drop_a;
    logic drop_b;
    logic drop_c;
  } aid_clear_t;

  // LOOP PROFILES
  localparam int unsigned NUM_PROFILE = 8;

  typedef struct packed {
    logic [1:0]         pll_order;    // 2 or 3
    logic               ambiguity;    // ambiguity count on
    logic               fll;          // FLL assistance on
    logic [2:0][31:0]   pll_k;        // k1 in [0]
    logic [1:0][31:0]   fll_k;
    logic [31:0]        dll_k;
    logic [15:0]        lock_threshold;
    logic [15:0]        loss_time;    // ms
  } loop_profile_t;

  typedef struct packed {
    loop_profile_t [NUM_PROFILE-1:0] profile;
  } loop_cfg_t;

  // BIT SYNCHRONIZATION
  typedef struct packed {
    logic               auto_align;   // switch the slot to its tracking mode after sync
    logic [LEN_W-1:0]   int_len;      // tracking integration length
    logic [PROFILE_W-1:0] profile;    // tracking profile
    logic [15:0]        gps_threshold;
    logic [15:0]        gps_margin;
    logic [15:0]        glo_threshold;
    logic [15:0]        glo_margin;
    logic [4:0]         mark_errors;  // symbol errors allowed in a time mark
  } bsync_cfg_t;

  // SNAPSHOT
  localparam int unsigned SNAP_WORDS = 4096;      // two 2048 x 64-bit macros
  localparam int unsigned SNAP_ADDR_W = 12;
  localparam int unsigned SNAP_SAMPLES_PER_WORD = 16;

  typedef struct packed {
    logic                     start;    // one-cycle pulse
    logic [ANT_W-1:0]         antenna;
    band_e                    band;
    logic signed [FDMA_W-1:0] fdma;
    logic [16:0]              length;   // samples, at most 65,536
    logic                     half;     // 1.022 Msps instead of 2.046 Msps
  } snap_cfg_t;

  typedef struct packed {
    logic               busy;
    logic               done;
    logic               rejected;
    logic               complete;     // the last capture ran to its full length
    logic [TIME_W-1:0]  start_sample; // input sample of the first captured sample
    logic [31:0]        phase;        // resampler phase at that sample
  } snap_status_t;

  // SEARCH
  localparam int unsigned ACQ_PEAKS = 4;

  typedef struct packed {
    logic               start;        // one-cycle pulse
    logic [PRN_W-1:0]   prn;
    band_e              band;
    logic [7:0]         lag_first;    // first group of 128 lags
    logic [7:0]         lag_count;
    logic signed [15:0] bin_first;
    logic [7:0]         bin_count;
    logic [31:0]        bin_spacing;  // carrier rate units
    logic [3:0]         coherent;     // ms, 1 to 10
    logic [7:0]         noncoherent;
  } acq_cfg_t;

  typedef struct packed {
    logic [31:0]        power;
    logic [15:0]        lag;          // half chips
    logic signed [7:0]  bin;
  } acq_cell_t;

  typedef struct packed {
    logic                          busy;
    logic                          done;
    logic                          rejected;
    acq_cell_t [ACQ_PEAKS-1:0]     peak;     // strongest in [0]
    logic [31:0]                   noise_sum;
    logic [31:0]                   noise_count;
  } acq_status_t;

endpackage
