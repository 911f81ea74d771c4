+incdir+dv/unit
-f rtl/lmk_pkg.f
rtl/aid/lmk_aid_fifo.sv
rtl/aid/lmk_aid.sv
dv/unit/aid/tb_aid.sv
