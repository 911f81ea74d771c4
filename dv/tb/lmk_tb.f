+incdir+dv/tb
+incdir+dv/tests
+incdir+dv/model
dv/tb/lmk_tb_if.sv
dv/tb/lmk_axil_if.sv
dv/tb/lmk_axi_if.sv
dv/tb/lmk_env_pkg.sv
dv/model/lmk_model_pkg.sv
dv/tb/lmk_dfe_probe.sv
dv/tests/lmk_tests_pkg.sv
dv/tb/lmk_snap_probe.sv
dv/tb/lmk_aid_props.sv
formal/lmk_rec_check.sv
formal/lmk_sched_check.sv
formal/lmk_sched_agent_check.sv
formal/lmk_sched_host_check.sv
formal/lmk_cgen_check.sv
formal/lmk_formal_bind.sv
dv/tb/tb_top.sv
