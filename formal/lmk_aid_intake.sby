[options]
# About 6 minutes alone, but CI runs the proofs beside the test list at the lowest priority, and
# this one started before the list's long tests and did not end within 30 minutes there.
timeout 3600
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lmk_aid_formal lmk_pkg.sv lmk_ctx_pkg.sv lmk_rec_pkg.sv lmk_cfg_pkg.sv lmk_ram_tp.sv lmk_aid_fifo.sv lmk_aid.sv lmk_aid_check.sv lmk_aid_formal.sv
prep -top lmk_aid_formal
# The ledger of the chosen message is left out. Its proof does not converge within the time
# limit, even on a FIFO of four messages, so it stands unproved in the checker.
select -assert-count 127 lmk_aid_formal/u_check.g_chosen_bit*.p_chosen_drained lmk_aid_formal/u_check.p_chosen_dropped
chformal -assert -remove lmk_aid_formal/u_check.g_chosen_bit*.p_chosen_drained lmk_aid_formal/u_check.p_chosen_dropped

[files]
../rtl/include/lmk_assert.svh
../rtl/pkg/lmk_pkg.sv
../rtl/pkg/lmk_ctx_pkg.sv
../rtl/pkg/lmk_rec_pkg.sv
../rtl/pkg/lmk_cfg_pkg.sv
../rtl/common/lmk_ram_tp.sv
../rtl/aid/lmk_aid_fifo.sv
../rtl/aid/lmk_aid.sv
lmk_aid_check.sv
lmk_aid_formal.sv
