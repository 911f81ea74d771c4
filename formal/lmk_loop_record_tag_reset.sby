[options]
timeout 1800
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --no-proc -D SYNTHESIS --top lmk_loop_record_tag_equiv lmk_pkg.sv lmk_ctx_pkg.sv lmk_rec_pkg.sv lmk_cfg_pkg.sv lmk_ram_sp.sv lmk_loop_pkg.sv lmk_loop_record.sv lmk_loop_record_tag_equiv.sv
hierarchy -top lmk_loop_record_tag_equiv
proc -norom
select -assert-count 48 lmk_loop_record_tag_equiv/c:$driver$u_gate.tag_gen_q[*]
cd lmk_loop_record_tag_equiv
connect -port $driver$u_gate.tag_gen_q[0] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[1] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[2] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[3] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[4] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[5] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[6] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[7] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[8] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[9] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[10] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[11] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[12] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[13] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[14] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[15] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[16] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[17] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[18] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[19] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[20] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[21] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[22] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[23] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[24] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[25] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[26] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[27] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[28] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[29] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[30] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[31] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[32] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[33] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[34] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[35] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[36] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[37] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[38] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[39] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[40] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[41] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[42] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[43] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[44] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[45] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[46] AD 8'b11111111
connect -port $driver$u_gate.tag_gen_q[47] AD 8'b11111111
cd ..
prep -top lmk_loop_record_tag_equiv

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
