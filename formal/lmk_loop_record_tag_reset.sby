[options]
timeout 1800
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top lmk_loop_record --top lmk_loop_record_tag_bind lmk_pkg.sv lmk_ctx_pkg.sv lmk_rec_pkg.sv lmk_cfg_pkg.sv lmk_ram_sp.sv lmk_loop_pkg.sv lmk_loop_record.sv lmk_loop_record_tag_equiv.sv
prep -top lmk_loop_record

[files]
../rtl/include/lmk_assert.svh
../rtl/pkg/lmk_pkg.sv
../rtl/pkg/lmk_ctx_pkg.sv
../rtl/pkg/lmk_rec_pkg.sv
../rtl/pkg/lmk_cfg_pkg.sv
../rtl/common/lmk_ram_sp.sv
../rtl/loop/lmk_loop_pkg.sv
../rtl/loop/lmk_loop_record.sv
lmk_loop_record_tag_equiv.sv
