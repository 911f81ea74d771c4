+incdir+dv/unit
+incdir+rtl/include
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/pkg/lmk_rec_pkg.sv
rtl/pkg/lmk_cfg_pkg.sv
rtl/cgen/lmk_cgen_jump_pkg.sv
dv/unit/cgen/tb_cgen.sv
