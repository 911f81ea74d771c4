+incdir+rtl/include
+incdir+dv/model
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/pkg/lmk_rec_pkg.sv
dv/model/lmk_model_pkg.sv
dv/model/lmk_model_check.sv
