+incdir+rtl/include
rtl/pkg/lmk_pkg.sv
rtl/corr/lmk_dump_arb.sv
rtl/corr/lmk_latch_arb.sv
dv/unit/corr/arb_tb.sv
