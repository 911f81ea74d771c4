package lmk_tests_pkg;

  import lmk_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_env_pkg::*;
`ifndef LMK_NO_TRACK
  import lmk_model_pkg::*;
`endif

`ifndef LMK_NO_TRACK
  // Slot set-up in the terms of the context words
  typedef struct {
    band_e       band;
    int unsigned prn;
    int          fdma;
    int unsigned antenna;
    longint      start_block;
    bit [63:0]   carr;
    bit [31:0]   carr_rate;
    bit [31:0]   code_rate;
    bit [31:0]   epoch;
    int unsigned chip;
    bit [31:0]   frac;
    int unsigned ms_in_bit;
    int unsigned int_len;
    int unsigned spacing;
    int unsigned partial;
    bit          wipe;
    int unsigned profile;
  } lmk_track_arm_t;
`endif

  typedef class lmk_rec_tests;

  `include "lmk_sys_tests.svh"
`ifndef LMK_NO_TRACK
  `include "lmk_track_tests.svh"
  `include "lmk_loop_tests.svh"
  `include "lmk_lock_tests.svh"
  `include "lmk_acq_tests.svh"
  `include "lmk_target_tests.svh"
  `include "lmk_dfe_tests.svh"
  `include "lmk_att_tests.svh"
  `include "lmk_aid_tests.svh"
`endif
  `include "lmk_rec_tests.svh"

endpackage
