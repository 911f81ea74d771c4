+incdir+dv/unit
-f rtl/lmk_pkg.f
rtl/rec/lmk_rec_intake.sv
rtl/rec/lmk_rec_writer.sv
rtl/rec/lmk_rec.sv
dv/unit/rec_mutants/tb_rec_mutants.sv
