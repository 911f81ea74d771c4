+incdir+dv/unit
+incdir+rtl/include
+incdir+dv/unit/corr
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/corr/lmk_corr_pkg.sv
rtl/corr/lmk_corr_table.sv
rtl/corr/lmk_corr_step.sv
rtl/corr/lmk_corr_carr.sv
rtl/corr/lmk_corr_code.sv
rtl/corr/lmk_corr_lane.sv
rtl/corr/lmk_corr_acc.sv
rtl/corr/lmk_corr_block.sv
rtl/corr/lmk_corr_nco.sv
rtl/corr/lmk_corr_stage.sv
rtl/corr/lmk_corr.sv
dv/unit/corr/corr_tb_pkg.sv
dv/unit/corr/tb.sv
