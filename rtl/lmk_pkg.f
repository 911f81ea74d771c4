+incdir+rtl/include
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/pkg/lmk_rec_pkg.sv
rtl/pkg/lmk_cfg_pkg.sv
rtl/pkg/lmk_reg_pkg.sv
rtl/common/lmk_sync.sv
rtl/common/lmk_rst_sync.sv
rtl/common/lmk_ram_sp.sv
rtl/common/lmk_ram_tp.sv
