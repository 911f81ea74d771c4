`verilator_config

// The packages hold the whole register map and record layout, including fields of units that are
// not built yet and constants that only software and the testbench read.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// The assertion macros read the synchronized reset in their disable condition, which Verilator
// counts as a synchronous use of an asynchronous reset. The same net drives BREADY, so Verilator
// names it after that port.
lint_off -rule SYNCASYNCNET -file "*rtl/top/lmk_top.sv" -match "*'m_axi_bready_o'*"

// Every front end samples on the master strobe, so all complete their blocks on the same cycle and
// the scheduler follows front end 0 alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/lmk_top.sv" -match "*'gps_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/lmk_top.sv" -match "*'glo_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/lmk_top.sv" -match "*'gps_newest'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/lmk_top.sv" -match "*'glo_newest'*"

// The last code generator port belongs to the search array, which lands later.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/lmk_top.sv" -match "*'cgen_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/lmk_top.sv" -match "*'cgen_gnt'*"
