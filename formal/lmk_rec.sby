[options]
timeout 900
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top lmk_rec_formal lmk_pkg.sv lmk_ctx_pkg.sv lmk_rec_pkg.sv lmk_cfg_pkg.sv lmk_ram_tp.sv lmk_rec_intake.sv lmk_rec_writer.sv lmk_rec_check.sv lmk_rec_formal.sv
prep -top lmk_rec_formal

[files]
../rtl/include/lmk_assert.svh
../rtl/pkg/lmk_pkg.sv
../rtl/pkg/lmk_ctx_pkg.sv
../rtl/pkg/lmk_rec_pkg.sv
../rtl/pkg/lmk_cfg_pkg.sv
../rtl/common/lmk_ram_tp.sv
../rtl/rec/lmk_rec_intake.sv
../rtl/rec/lmk_rec_writer.sv
lmk_rec_check.sv
lmk_rec_formal.sv
