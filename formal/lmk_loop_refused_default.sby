[options]
timeout 1800
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top lmk_loop --top lmk_loop_refused_bind lmk_pkg.sv lmk_ctx_pkg.sv lmk_rec_pkg.sv lmk_cfg_pkg.sv lmk_reg_pkg.sv lmk_sync.sv lmk_rst_sync.sv lmk_ram_sp.sv lmk_ram_tp.sv lmk_loop_pkg.sv lmk_loop_cordic.sv lmk_loop_mul.sv lmk_loop_queue.sv lmk_loop_front.sv lmk_loop_lock.sv lmk_loop_filter.sv lmk_loop_disc.sv lmk_loop_aid.sv lmk_loop_record.sv lmk_loop_core.sv lmk_loop.sv lmk_loop_refused_equiv.sv
prep -top lmk_loop

[files]
../rtl/include/lmk_assert.svh
../rtl/pkg/lmk_pkg.sv
../rtl/pkg/lmk_ctx_pkg.sv
../rtl/pkg/lmk_rec_pkg.sv
../rtl/pkg/lmk_cfg_pkg.sv
../rtl/pkg/lmk_reg_pkg.sv
../rtl/common/lmk_sync.sv
../rtl/common/lmk_rst_sync.sv
../rtl/common/lmk_ram_sp.sv
../rtl/common/lmk_ram_tp.sv
../rtl/loop/lmk_loop_pkg.sv
../rtl/loop/lmk_loop_cordic.sv
../rtl/loop/lmk_loop_mul.sv
../rtl/loop/lmk_loop_queue.sv
../rtl/loop/lmk_loop_front.sv
../rtl/loop/lmk_loop_lock.sv
../rtl/loop/lmk_loop_filter.sv
../rtl/loop/lmk_loop_disc.sv
../rtl/loop/lmk_loop_aid.sv
../rtl/loop/lmk_loop_record.sv
../rtl/loop/lmk_loop_core.sv
../rtl/loop/lmk_loop.sv
lmk_loop_refused_equiv.sv
