package lmk_env_pkg;

  import lmk_pkg::*;
  import lmk_rec_pkg::*;

  int unsigned lmk_errors;

  function automatic void lmk_fail(string text);
    lmk_errors++;
    $error("%s", text);
  endfunction

  function automatic void lmk_check(bit condition, string text);
    if (!condition) lmk_fail(text);
  endfunction

  `include "lmk_tb_regs.svh"
  `include "lmk_axil_driver.svh"
  `include "lmk_axi_mem.svh"
  `include "lmk_sig_gen.svh"
  `include "lmk_fe_driver.svh"
  `include "lmk_record.svh"
  `include "lmk_host.svh"
  `include "lmk_env.svh"
  `include "lmk_acq_env.svh"
  `include "lmk_aid_src.svh"

endpackage
