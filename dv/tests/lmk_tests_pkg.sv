package lmk_tests_pkg;

  import lmk_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_env_pkg::*;
`ifndef LMK_NO_TRACK
  import lmk_model_pkg::*;
`endif

  `include "lmk_sys_tests.svh"
`ifndef LMK_NO_TRACK
  `include "lmk_track_tests.svh"
  `include "lmk_loop_tests.svh"
  `include "lmk_acq_tests.svh"
  `include "lmk_target_tests.svh"
`endif

endpackage
