// Gate-level stand-in for the binds of the formal checkers.
// The checkers look into the RTL's internal signals, which a netlist does not keep, so the
// gate-level bench runs without them. The control-output check of tb_gate_top runs instead.
module lmk_formal_bind;
endmodule
