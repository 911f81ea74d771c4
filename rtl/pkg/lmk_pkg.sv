// Sizes, shared types and the internal buses of the baseband.
package lmk_pkg;

  // SIZES
  localparam int unsigned NUM_ANT = 4;
  localparam int unsigned NUM_BAND = 2;
  localparam int unsigned NUM_RING = NUM_ANT * NUM_BAND;
  localparam int unsigned NUM_ENGINE = 12;
  localparam int unsigned NUM_PHASE = 4;
  localparam int unsigned NUM_SLOT = NUM_ENGINE * NUM_PHASE;
  localparam int unsigned NUM_EVENT = 2;
  localparam int unsigned NUM_IRQ = 4;

  localparam int unsigned ANT_W = 2;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned ENGINE_W = 4;
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned GEN_W = 4;

  localparam int unsigned FE_W = 4;
  localparam int unsigned GAIN_W = 6;
  localparam int unsigned SAMPLE_W = 4;
  localparam int unsigned TIME_W = 64;

  // BLOCKS AND SCHEDULE
  localparam int unsigned BLOCK_LEN = 64;
  localparam int unsigned PAIRS_PER_BLOCK = BLOCK_LEN / 2;
  localparam int unsigned PAIR_W = 5;
  localparam int unsigned RING_DEPTH = 4;
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned PHASE_CYCLES = 64;
  localparam int unsigned ROUND_CYCLES = NUM_PHASE * PHASE_CYCLES;
  localparam int unsigned CYCLE_W = 6;

  // Cycle of the round on which the request numbers are copied. Phase 0 slots of the next round
  // are loaded from cycle 192 on, so the copy is taken just before.
  localparam int unsigned COPY_CYCLE = 190;

  // Cycle of the phase on which each engine receives its next slot.
  localparam int unsigned LOAD_CYCLE = 12;

  // CODES
  localparam int unsigned GPS_CODE_LEN = 1023;
  localparam int unsigned GLO_CODE_LEN = 511;
  localparam int unsigned CHIP_W = 10;
  localparam int unsigned CODE_WIN = 16;
  localparam int unsigned CODE_WIN_BACK = 2;
  localparam int unsigned PRN_W = 6;
  localparam int unsigned GPS_PRN_MIN = 1;
  localparam int unsigned GPS_PRN_MAX = 37;
  localparam int unsigned MS_IN_BIT = 20;
  localparam int unsigned MS_W = 5;
  localparam int unsigned INT_LEN_MAX = 20;
  localparam int unsigned LEN_W = 5;
  localparam int unsigned SPACING_W = 3;
  localparam int unsigned PROFILE_W = 3;
  localparam int unsigned FDMA_W = 4;

  // NCO WIDTHS
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned CYC_W = 32;
  localparam int unsigned EPOCH_W = 32;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned ACC_W = 32;

  // CODE GENERATOR
  localparam int unsigned CGEN_REQ = NUM_ENGINE + 1;
  localparam int unsigned CGEN_REQ_W = 4;
  localparam int unsigned CGEN_ACQ_PORT = NUM_ENGINE;

  typedef enum logic {
    BAND_GPS = 1'b0,
    BAND_GLO = 1'b1
  } band_e;

  typedef enum logic [1:0] {
    SLOT_IDLE    = 2'd0,
    SLOT_ARMED   = 2'd1,
    SLOT_RUNNING = 2'd2,
    SLOT_FAULTED = 2'd3
  } slot_state_e;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
  } iq_t;

  typedef struct packed {
    logic signed [FE_W-1:0] i;
    logic signed [FE_W-1:0] q;
  } fe_sample_t;

  // RING BUS
  // Ring r carries band r mod 2 of antenna r div 2.
  // One bus per ring. In cycles 0 to 31 of every phase it carries pair p = cycle of the block that
  // was newest at the round's start: sample 2p in lane 0 and 2p+1 in lane 1.
  typedef struct packed {
    logic                valid;
    logic [BLOCK_W-1:0]  block;
    logic [PAIR_W-1:0]   pair;
    iq_t [1:0]           sample;
  } ring_bus_t;

  // ROUND TIMING
  typedef struct packed {
    logic                round_start;  // cycle 0 of a round
    logic [PHASE_W-1:0]  phase;
    logic [CYCLE_W-1:0]  cycle;         // cycle within the phase
    logic                running;       // at least one round has started
  } sched_time_t;

  // Round timing of the next cycle, known one cycle ahead but for the block completion that
  // starts a round
  typedef struct packed {
    logic                open;  // a GLONASS completion in this cycle starts a round in the next
    logic                due;   // a round starts in the next cycle in any case
    logic                step;  // without a start, the round cycle steps by one, else it holds
  } round_ahead_t;

  // CODE WINDOW SERVICE
  typedef struct packed {
    logic                valid;
    band_e               band;
    logic [PRN_W-1:0]    prn;
    logic [CHIP_W-1:0]   chip;          // first chip of the window
  } cgen_req_t;

  typedef struct packed {
    logic                valid;
    logic [CODE_WIN-1:0] chips;         // bit i is the code bit of chip (chip + i) mod length
  } cgen_rsp_t;

  // ACCUMULATORS
  typedef struct packed {
    logic signed [ACC_W-1:0] e_i;
    logic signed [ACC_W-1:0] e_q;
    logic signed [ACC_W-1:0] p_i;
    logic signed [ACC_W-1:0] p_q;
    logic signed [ACC_W-1:0] l_i;
    logic signed [ACC_W-1:0] l_q;
  } epl_t;

  // DUMP BUS
  typedef enum logic [1:0] {
    DUMP_KIND_DUMP   = 2'd0,
    DUMP_KIND_STATUS = 2'd1
  } dump_kind_e;

  typedef struct packed {
    logic partial_valid;  // the partial was latched in this integration
    logic short_int;      // closed early by a mode update
    logic invalid;        // samples were skipped in this integration
    logic first;          // first dump after start
  } dump_flags_t;

  typedef enum logic [3:0] {
    STATUS_NONE         = 4'd0,
    STATUS_DISABLED     = 4'd1,
    STATUS_START_MISSED = 4'd2,
    STATUS_FAULT        = 4'd3,
    STATUS_RESYNC_LOST  = 4'd4
  } status_code_e;

  // Slot settings that units behind the dump bus need
  typedef struct packed {
    logic                     rate_hw;     // rate channel owned by the loops
    logic                     mode_hw;     // mode channel owned by bit synchronization
    logic signed [FDMA_W-1:0] fdma;
    logic [MS_W-1:0]          ms_in_bit;   // ms-in-bit of the dump's epoch
    logic [LEN_W-1:0]         int_len;     // mode in effect after the dump
    logic [SPACING_W-1:0]     spacing;
    logic [LEN_W-1:0]         partial;
    logic                     wipe;
    logic [PROFILE_W-1:0]     profile;
  } dump_slot_t;

  typedef struct packed {
    logic                   valid;
    dump_kind_e             kind;
    status_code_e           status;
    logic [SLOT_W-1:0]      slot;
    logic [GEN_W-1:0]       generation;
    band_e                  band;
    logic [TIME_W-1:0]      sample_time;       // input sample of the epoch sample
    logic [EPOCH_W-1:0]     epoch;       // epoch count raised on that sample
    logic [LEN_W-1:0]       int_len;
    logic [PROFILE_W-1:0]   profile;
    logic                   rate_applied;
    logic                   mode_applied;
    logic [FRAC_W-1:0]      carr_rate;
    logic [FRAC_W-1:0]      code_rate;
    dump_flags_t            flags;
    dump_slot_t             setting;
    epl_t                   total;
    epl_t                   partial;
  } dump_t;

  // TIC BROADCAST AND LATCHES
  typedef struct packed {
    logic               active;   // T is valid and not yet closed
    logic [TIME_W-1:0]  sample;   // T, a multiple of 4
    logic [15:0]        number;
  } tic_t;

  typedef struct packed {
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    logic [GEN_W-1:0]   generation;
    band_e              band;
    logic [15:0]        tic_number;
    logic [EPOCH_W-1:0] epoch;
    logic [CHIP_W-1:0]  chip;
    logic [FRAC_W-1:0]  code_frac;
    logic [MS_W-1:0]    ms_in_bit;
    logic [CYC_W-1:0]   carr_cycles;
    logic [FRAC_W-1:0]  carr_frac;
    logic [FRAC_W-1:0]  carr_rate;
    logic [FRAC_W-1:0]  code_rate;
  } latch_t;

  // CARRIER TABLE OF THE SNAPSHOT MIXER AND THE SEARCH
  localparam int unsigned CARR_TABLE_INDEX_W = 5;
  localparam int unsigned CARR_TABLE_W = 4;

  // round(6 cos(2 pi k / 32)), half away from zero
  function automatic logic signed [CARR_TABLE_W-1:0] carr_cos(input logic [CARR_TABLE_INDEX_W-1:0] index);
    unique case (index)
      5'd0, 5'd1, 5'd2, 5'd30, 5'd31: return 4'sd6;
      5'd3, 5'd29:                    return 4'sd5;
      5'd4, 5'd28:                    return 4'sd4;
      5'd5, 5'd27:                    return 4'sd3;
      5'd6, 5'd26:                    return 4'sd2;
      5'd7, 5'd25:                    return 4'sd1;
      5'd8, 5'd24:                    return 4'sd0;
      5'd9, 5'd23:                    return -4'sd1;
      5'd10, 5'd22:                   return -4'sd2;
      5'd11, 5'd21:                   return -4'sd3;
      5'd12, 5'd20:                   return -4'sd4;
      5'd13, 5'd19:                   return -4'sd5;
      default:                        return -4'sd6;
    endcase
  endfunction

  function automatic logic signed [CARR_TABLE_W-1:0] carr_sin(input logic [CARR_TABLE_INDEX_W-1:0] index);
    return carr_cos(index - CARR_TABLE_INDEX_W'(8));
  endfunction

  // AIDING INTAKE TO THE LOOPS
  localparam int unsigned AID_GEN_W = 8;
  localparam int unsigned AID_TAG_W = 48;
  localparam int unsigned AID_DEPTH = 64;           // messages in the intake FIFO
  localparam int unsigned AID_LEVEL_W = 7;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [AID_GEN_W-1:0]   generation;
    logic [AID_TAG_W-1:0]   tag;          // input sample, bits 47:0
    logic signed [31:0]     freq;         // 2^-32 cycle per band sample
    logic signed [31:0]     rate;         // 2^-40 cycle per band sample per ms
  } aid_msg_t;

  // Drain port, valid held until ready
  typedef struct packed {
    logic     valid;
    aid_msg_t msg;
  } aid_wr_t;

  // INTERRUPT LINES
  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_SEARCH_TIME = 1;
  localparam int unsigned IRQ_TRACK = 2;
  localparam int unsigned IRQ_ERROR = 3;

endpackage
