[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
# Mutant row 157 against the loop's aiding block: a copy of lmk_loop_aid with the row's line
# changed, paired with the design signal by signal. The line is part of an assertion. The run stops with an error when the copy lacks the change or when
# any pair is not proved equal.
exec -expect-return 0 -- sed -e "159s/(scaled_q <= 27'sd54976511)/(scaled_q <= 27'sd54976512)/" -e "s/^module lmk_loop_aid$/module lmk_loop_aid_mutant/" lmk_loop_aid.sv > lmk_loop_aid_mutant.sv
exec -expect-return 0 -- grep -q "(scaled_q <= 27'sd54976512) && (scaled_q >= -27'sd54976512), clk_i," lmk_loop_aid_mutant.sv
read_slang --top lmk_loop_aid --top lmk_loop_aid_mutant lmk_pkg.sv lmk_ctx_pkg.sv lmk_rec_pkg.sv lmk_cfg_pkg.sv lmk_loop_pkg.sv lmk_loop_aid.sv lmk_loop_aid_mutant.sv
proc
memory
opt_clean
async2sync
design -save copies
equiv_make lmk_loop_aid lmk_loop_aid_mutant equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
design -load copies
delete lmk_loop_aid_mutant
hierarchy -top lmk_loop_aid
prep -top lmk_loop_aid

[files]
../rtl/include/lmk_assert.svh
../rtl/pkg/lmk_pkg.sv
../rtl/pkg/lmk_ctx_pkg.sv
../rtl/pkg/lmk_rec_pkg.sv
../rtl/pkg/lmk_cfg_pkg.sv
../rtl/loop/lmk_loop_pkg.sv
../rtl/loop/lmk_loop_aid.sv
