+incdir+dv/unit
+incdir+rtl/include
+incdir+dv/unit/corr
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/corr/lmk_corr_pkg.sv
dv/gate/lmk_corr_gate.sv
dv/unit/corr/corr_tb_pkg.sv
dv/unit/corr/tb.sv
