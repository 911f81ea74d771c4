+incdir+dv/unit
+incdir+dv/model
+incdir+rtl/include
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/pkg/lmk_rec_pkg.sv
rtl/pkg/lmk_cfg_pkg.sv
rtl/common/lmk_ram_sp.sv
rtl/common/lmk_ram_tp.sv
rtl/acq/lmk_acq_pkg.sv
rtl/acq/lmk_acq_feed.sv
rtl/acq/lmk_acq_code.sv
rtl/acq/lmk_acq_array.sv
rtl/acq/lmk_acq_power.sv
rtl/acq/lmk_acq.sv
dv/model/lmk_model_pkg.sv
dv/unit/acq/tb_acq.sv
