+incdir+dv/unit
+incdir+rtl/include
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/pkg/lmk_rec_pkg.sv
rtl/pkg/lmk_cfg_pkg.sv
rtl/common/lmk_ram_tp.sv
rtl/bsync/lmk_bsync_pkg.sv
rtl/bsync/lmk_bsync_fifo.sv
rtl/bsync/lmk_bsync_intake.sv
rtl/bsync/lmk_bsync_search.sv
rtl/bsync/lmk_bsync_piece.sv
rtl/bsync/lmk_bsync_soft.sv
rtl/bsync/lmk_bsync_batch.sv
rtl/bsync/lmk_bsync_commit.sv
rtl/bsync/lmk_bsync.sv
dv/unit/bsync/bsync_tb_pkg.sv
dv/unit/bsync/tb.sv
