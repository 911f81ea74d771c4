+incdir+dv/unit
+incdir+rtl/include
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/pkg/lmk_rec_pkg.sv
rtl/pkg/lmk_cfg_pkg.sv
rtl/common/lmk_ram_sp.sv
rtl/cgen/lmk_cgen_jump_pkg.sv
rtl/cgen/lmk_cgen.sv
rtl/snap/lmk_snap_pkg.sv
rtl/snap/lmk_snap_path.sv
rtl/snap/lmk_snap.sv
rtl/acq/lmk_acq_pkg.sv
rtl/acq/lmk_acq_feed.sv
rtl/acq/lmk_acq_code.sv
rtl/acq/lmk_acq_array.sv
rtl/acq/lmk_acq_power.sv
rtl/acq/lmk_acq.sv
dv/unit/acq_design/tb_acq_design.sv
