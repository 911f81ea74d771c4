+incdir+dv/unit
+incdir+rtl/include
rtl/pkg/lmk_pkg.sv
rtl/corr/lmk_hold_arb.sv
dv/unit/corr/arb_tb.sv
