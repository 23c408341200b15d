rtl/ugr_pkg.sv
rtl/ugr_seq_pkg.sv
rtl/ugr_line_pkg.sv
rtl/ugr_bf_pkg.sv
rtl/ugr_ms_pkg.sv
rtl/ugr_xor_pkg.sv
rtl/ugr_ram_pkg.sv
rtl/ugr_ram_sp.sv
rtl/ugr_ram_sp_macro.sv
rtl/ugr_ram_1r1w.sv
rtl/ugr_ram_1r1w_macro.sv
rtl/ugr_reset_sync.sv
rtl/ugr_fifo.sv
rtl/ugr_regs_epoch.sv
rtl/ugr_regs_tables.sv
rtl/ugr_regs_events.sv
rtl/ugr_regs_stripe.sv
rtl/ugr_regs_cal.sv
rtl/ugr_regs_apb.sv
rtl/ugr_regs.sv
rtl/ugr_intake_queue.sv
rtl/ugr_intake.sv
rtl/ugr_seq_age.sv
rtl/ugr_seq_pick.sv
rtl/ugr_seq_port.sv
rtl/ugr_seq_timer.sv
rtl/ugr_seq_read.sv
rtl/ugr_seq_track.sv
rtl/ugr_seq_slot.sv
rtl/ugr_seq_dispatch.sv
rtl/ugr_seq_cpl.sv
rtl/ugr_seq_stripe.sv
rtl/ugr_seq_ctx.sv
rtl/ugr_seq.sv
rtl/ugr_track_hist.sv
rtl/ugr_track_est.sv
rtl/ugr_track.sv
rtl/ugr_sbuf_fifo.sv
rtl/ugr_sbuf_freelist.sv
rtl/ugr_sbuf_segs.sv
rtl/ugr_sbuf_port.sv
rtl/ugr_sbuf_rd.sv
rtl/ugr_sbuf_soft_rd.sv
rtl/ugr_sbuf.sv
rtl/ugr_llr.sv
rtl/ugr_code_rom.sv
rtl/ugr_code_compile.sv
rtl/ugr_code_lists.sv
rtl/ugr_code_layers.sv
rtl/ugr_code.sv
rtl/ugr_bf_buf.sv
rtl/ugr_bf_load.sv
rtl/ugr_bf_dec.sv
rtl/ugr_drain_fifo.sv
rtl/ugr_drain.sv
rtl/ugr_bf_drain.sv
rtl/ugr_bf.sv
rtl/ugr_ms_post.sv
rtl/ugr_ms_load.sv
rtl/ugr_ms_issue.sv
rtl/ugr_ms_phase1.sv
rtl/ugr_ms_qfifo.sv
rtl/ugr_ms_phase2.sv
rtl/ugr_ms_dec.sv
rtl/ugr_ms_drain.sv
rtl/ugr_ms.sv
rtl/ugr_verify_crc.sv
rtl/ugr_verify_syndrome.sv
rtl/ugr_verify_stats.sv
rtl/ugr_verify.sv
rtl/ugr_out.sv
rtl/ugr_xor_rebuild.sv
rtl/ugr_xor.sv
rtl/ugr_cal_log_rom.sv
rtl/ugr_cal_count.sv
rtl/ugr_cal_hist.sv
rtl/ugr_cal_fit.sv
rtl/ugr_cal.sv
rtl/ugr_top.sv
