// Host record formats and the record source interface.
package lmk_rec_pkg;

  import lmk_pkg::*;

  localparam int unsigned REC_BYTES = 64;
  localparam int unsigned REC_BEATS = 8;
  localparam int unsigned REC_PAYLOAD_W = 384;
  localparam int unsigned REC_TIME_W = 48;
  localparam int unsigned REC_TYPES = 9;
  localparam logic [7:0] REC_NO_SLOT = 8'hFF;

  typedef enum logic [7:0] {
    REC_DUMP    = 8'd0,
    REC_MEAS    = 8'd1,
    REC_TIC     = 8'd2,
    REC_SYMBOLS = 8'd3,
    REC_ACQ     = 8'd4,
    REC_EVENT   = 8'd5,
    REC_ERROR   = 8'd6,
    REC_STATUS  = 8'd7,
    REC_DIFF    = 8'd8
  } rec_type_e;

  // Beat 0 is {sequence, flags, slot, type}; beat 1 is {aux, time}; beats 2 to 7 hold the payload,
  // low bits first. The sequence number is added by the record unit.
  typedef struct packed {
    logic [REC_PAYLOAD_W-1:0] payload;
    logic [15:0]              aux;
    logic [REC_TIME_W-1:0]    sample_time;
    logic [15:0]              flags;
    logic [7:0]               slot;
    rec_type_e                kind;
  } rec_t;

  // DUMP FLAGS
  localparam int unsigned DUMP_F_FIRST = 0;
  localparam int unsigned DUMP_F_INVALID = 1;
  localparam int unsigned DUMP_F_SHORT = 2;
  localparam int unsigned DUMP_F_PARTIAL = 3;
  localparam int unsigned DUMP_F_RATE_APPLIED = 4;
  localparam int unsigned DUMP_F_MODE_APPLIED = 5;
  localparam int unsigned DUMP_F_GEN_LO = 6;      // generation in bits 9:6
  localparam int unsigned DUMP_F_PROFILE_LO = 10; // profile in bits 12:10
  localparam int unsigned DUMP_F_BAND = 13;

  // ERROR CODES (aux of an error record)
  typedef enum logic [15:0] {
    ERR_RING_OVERRUN   = 16'd1,
    ERR_STROBE         = 16'd2,
    ERR_CTX_DOUBLE     = 16'd3,
    ERR_TIC_SKIPPED    = 16'd4,
    ERR_EVENT_MISSED   = 16'd5,
    ERR_LATE_UPDATE    = 16'd6,
    ERR_LOOP_OVERFLOW  = 16'd7,
    ERR_COMMIT_REFUSED = 16'd8,
    ERR_AID_DROP       = 16'd9
  } err_code_e;

endpackage
