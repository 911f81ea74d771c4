[options]
timeout 1800
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top lmk_dfe_dc_shift_formal lmk_pkg.sv lmk_ctx_pkg.sv lmk_rec_pkg.sv lmk_cfg_pkg.sv lmk_sched_pkg.sv lmk_sched_seq.sv lmk_dfe_notch_table.sv lmk_dfe_notch.sv lmk_dfe_blank.sv lmk_dfe_agc.sv lmk_dfe_mixer.sv lmk_dfe_fir.sv lmk_dfe_ring.sv lmk_dfe.sv lmk_dfe_dc_shift_formal.sv
prep -top lmk_dfe_dc_shift_formal

[files]
../rtl/include/lmk_assert.svh
../rtl/pkg/lmk_pkg.sv
../rtl/pkg/lmk_ctx_pkg.sv
../rtl/pkg/lmk_rec_pkg.sv
../rtl/pkg/lmk_cfg_pkg.sv
../rtl/sched/lmk_sched_pkg.sv
../rtl/sched/lmk_sched_seq.sv
../rtl/dfe/lmk_dfe_notch_table.sv
../rtl/dfe/lmk_dfe_notch.sv
../rtl/dfe/lmk_dfe_blank.sv
../rtl/dfe/lmk_dfe_agc.sv
../rtl/dfe/lmk_dfe_mixer.sv
../rtl/dfe/lmk_dfe_fir.sv
../rtl/dfe/lmk_dfe_ring.sv
../rtl/dfe/lmk_dfe.sv
lmk_dfe_dc_shift_formal.sv
