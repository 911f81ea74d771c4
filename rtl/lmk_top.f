+incdir+rtl/include
rtl/pkg/lmk_pkg.sv
rtl/pkg/lmk_ctx_pkg.sv
rtl/pkg/lmk_rec_pkg.sv
rtl/pkg/lmk_cfg_pkg.sv
rtl/pkg/lmk_reg_pkg.sv
rtl/common/lmk_sync.sv
rtl/common/lmk_rst_sync.sv
rtl/common/lmk_ram_sp.sv
rtl/common/lmk_ram_tp.sv
rtl/cgen/lmk_cgen_jump_pkg.sv
rtl/corr/lmk_corr_pkg.sv
rtl/sched/lmk_sched_pkg.sv
rtl/dfe/lmk_dfe.sv
rtl/dfe/lmk_dfe_agc.sv
rtl/dfe/lmk_dfe_fir.sv
rtl/dfe/lmk_dfe_mixer.sv
rtl/dfe/lmk_dfe_ring.sv
rtl/dfe/lmk_dfe_blank.sv
rtl/dfe/lmk_dfe_notch.sv
rtl/dfe/lmk_dfe_notch_table.sv
rtl/cgen/lmk_cgen.sv
rtl/sched/lmk_sched.sv
rtl/sched/lmk_sched_bank.sv
rtl/sched/lmk_sched_clone.sv
rtl/sched/lmk_sched_host.sv
rtl/sched/lmk_sched_life.sv
rtl/sched/lmk_sched_scrub.sv
rtl/sched/lmk_sched_seq.sv
rtl/sched/lmk_secded_dec.sv
rtl/sched/lmk_secded_enc.sv
rtl/corr/lmk_corr.sv
rtl/corr/lmk_corr_acc.sv
rtl/corr/lmk_corr_block.sv
rtl/corr/lmk_corr_carr.sv
rtl/corr/lmk_corr_code.sv
rtl/corr/lmk_corr_lane.sv
rtl/corr/lmk_corr_nco.sv
rtl/corr/lmk_corr_stage.sv
rtl/corr/lmk_corr_step.sv
rtl/corr/lmk_corr_table.sv
rtl/corr/lmk_hold_arb.sv
rtl/att/lmk_att_pkg.sv
rtl/att/lmk_att_slots.sv
rtl/att/lmk_att_half.sv
rtl/att/lmk_att_walk.sv
rtl/att/lmk_att.sv
rtl/tbase/lmk_tbase.sv
rtl/tbase/lmk_tbase_event.sv
rtl/rec/lmk_rec.sv
rtl/rec/lmk_rec_intake.sv
rtl/rec/lmk_rec_writer.sv
rtl/csr/lmk_csr.sv
rtl/csr/lmk_csr_irq.sv
rtl/csr/lmk_csr_file.sv
rtl/csr/lmk_csr_regs.sv
rtl/csr/lmk_csr_units.sv
rtl/snap/lmk_snap_pkg.sv
rtl/snap/lmk_snap_path.sv
rtl/snap/lmk_snap.sv
rtl/acq/lmk_acq_pkg.sv
rtl/acq/lmk_acq_feed.sv
rtl/acq/lmk_acq_code.sv
rtl/acq/lmk_acq_array.sv
rtl/acq/lmk_acq_power.sv
rtl/acq/lmk_acq.sv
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
rtl/bsync/lmk_bsync_pkg.sv
rtl/bsync/lmk_bsync_fifo.sv
rtl/bsync/lmk_bsync_intake.sv
rtl/bsync/lmk_bsync_search.sv
rtl/bsync/lmk_bsync_piece.sv
rtl/bsync/lmk_bsync_soft.sv
rtl/bsync/lmk_bsync_batch.sv
rtl/bsync/lmk_bsync_commit.sv
rtl/bsync/lmk_bsync.sv
rtl/aid/lmk_aid_fifo.sv
rtl/aid/lmk_aid.sv
rtl/top/lmk_top.sv
