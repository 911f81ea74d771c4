package lmk_model_pkg;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_rec_pkg::*;

  `include "lmk_model_code.svh"
  `include "lmk_model_dfe.svh"
  `include "lmk_model_rec.svh"
  `include "lmk_model_slot.svh"
  `include "lmk_model_track.svh"
  `include "lmk_model_aid.svh"
  `include "lmk_model_loop.svh"
  `include "lmk_model_bsync.svh"
  `include "lmk_model_acq.svh"
  `include "lmk_model_att.svh"
  `include "lmk_model_scoreboard.svh"

endpackage
