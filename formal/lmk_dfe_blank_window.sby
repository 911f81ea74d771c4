[options]
timeout 1800
mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang --top lmk_dfe_blank_window_formal lmk_pkg.sv lmk_ctx_pkg.sv lmk_rec_pkg.sv lmk_cfg_pkg.sv lmk_dfe_blank.sv lmk_dfe_blank_window_formal.sv
prep -top lmk_dfe_blank_window_formal

[files]
../rtl/include/lmk_assert.svh
../rtl/pkg/lmk_pkg.sv
../rtl/pkg/lmk_ctx_pkg.sv
../rtl/pkg/lmk_rec_pkg.sv
../rtl/pkg/lmk_cfg_pkg.sv
../rtl/dfe/lmk_dfe_blank.sv
lmk_dfe_blank_window_formal.sv
