[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
# Mutant row 152 against the intake: a copy of lmk_aid with the row's line changed, paired with
# the design signal by signal. The run stops with an error when the copy lacks the change or when
# any pair is not proved equal.
exec -expect-return 0 -- sed -e "104s/assign unused_beat = ^s_axis_aid_tdata_i\[7:6\];/assign unused_beat = ~^s_axis_aid_tdata_i[7:6];/" -e "s/^module lmk_aid$/module lmk_aid_mutant/" lmk_aid.sv > lmk_aid_mutant.sv
exec -expect-return 0 -- grep -q "assign unused_beat = ~^s_axis_aid_tdata_i\[7:6\];" lmk_aid_mutant.sv
read_slang --top lmk_aid --top lmk_aid_mutant lmk_pkg.sv lmk_ctx_pkg.sv lmk_rec_pkg.sv lmk_cfg_pkg.sv lmk_ram_tp.sv lmk_aid_fifo.sv lmk_aid.sv lmk_aid_mutant.sv
proc
memory
opt_clean
async2sync
design -save copies
equiv_make lmk_aid lmk_aid_mutant equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
design -load copies
delete lmk_aid_mutant
hierarchy -top lmk_aid
prep -top lmk_aid

[files]
../rtl/include/lmk_assert.svh
../rtl/pkg/lmk_pkg.sv
../rtl/pkg/lmk_ctx_pkg.sv
../rtl/pkg/lmk_rec_pkg.sv
../rtl/pkg/lmk_cfg_pkg.sv
../rtl/common/lmk_ram_tp.sv
../rtl/aid/lmk_aid_fifo.sv
../rtl/aid/lmk_aid.sv
