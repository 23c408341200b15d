rtl/ugr_chk_arm.sv
rtl/ugr_fifo_chk.sv
rtl/ugr_regs_chk.sv
rtl/ugr_intake_chk.sv
rtl/ugr_seq_chk.sv
rtl/ugr_track_hist_chk.sv
rtl/ugr_track_est_chk.sv
rtl/ugr_track_chk.sv
rtl/ugr_ram_sp_chk.sv
rtl/ugr_ram_1r1w_chk.sv
rtl/ugr_sbuf_freelist_chk.sv
rtl/ugr_sbuf_segs_chk.sv
rtl/ugr_sbuf_port_chk.sv
rtl/ugr_sbuf_chk.sv
rtl/ugr_llr_chk.sv
rtl/ugr_code_chk.sv
rtl/ugr_code_layers_chk.sv
rtl/ugr_drain_fifo_chk.sv
rtl/ugr_bf_chk.sv
rtl/ugr_ms_issue_chk.sv
rtl/ugr_ms_qfifo_chk.sv
rtl/ugr_ms_phase1_chk.sv
rtl/ugr_ms_phase2_chk.sv
rtl/ugr_ms_chk.sv
rtl/ugr_verify_stats_chk.sv
rtl/ugr_verify_chk.sv
rtl/ugr_out_chk.sv
rtl/ugr_xor_chk.sv
rtl/ugr_cal_chk.sv
rtl/ugr_reset_sync_chk.sv
rtl/ugr_top_cover_chk.sv
