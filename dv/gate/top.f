+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
+incdir+dv/model
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/pkg/lmk_rec_pkg.sv
rtl/pkg/lmk_cfg_pkg.sv
rtl/pkg/lmk_reg_pkg.sv
dv/tb/lmk_tb_if.sv
dv/tb/lmk_axil_if.sv
dv/tb/lmk_axi_if.sv
dv/tb/lmk_env_pkg.sv
dv/model/lmk_model_pkg.sv
dv/tests/lmk_tests_pkg.sv
dv/gate/lmk_formal_bind.sv
dv/tb/tb_top.sv
dv/gate/tb_gate_top.sv
