+incdir+dv/unit
-f rtl/lmk_pkg.f
rtl/loop/lmk_loop_pkg.sv
rtl/loop/lmk_loop_cordic.sv
rtl/loop/lmk_loop_mul.sv
rtl/loop/lmk_loop_queue.sv
rtl/loop/lmk_loop_front.sv
rtl/loop/lmk_loop_lock.sv
rtl/loop/lmk_loop_filter.sv
rtl/loop/lmk_loop_disc.sv
rtl/loop/lmk_loop_aid.sv
rtl/loop/lmk_loop_record.sv
rtl/loop/lmk_loop_core.sv
rtl/loop/lmk_loop.sv
+incdir+dv/model
dv/model/lmk_model_pkg.sv
dv/unit/loop_mutants/tb_loop_mutants.sv
