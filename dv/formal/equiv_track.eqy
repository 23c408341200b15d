# base: 3e0a2b2
# ugr_track_hist is a black box, because its lookup response fields are now reset.
[gold]
read_slang --keep-hierarchy --top ugr_track build/equiv/3e0a2b2/rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_track_hist.sv build/equiv/3e0a2b2/rtl/ugr_track_est.sv build/equiv/3e0a2b2/rtl/ugr_track.sv -f dv/macros/macros.f
hierarchy -top ugr_track
blackbox ugr_ram_1r1w$* ugr_ram_sp$* ugr_track_hist$*
hierarchy -top ugr_track
proc
flatten
opt_clean
memory_map
opt_clean
async2sync

# The flops renamed in the estimator take their old names, so every flop is matched by name.
[gate]
read_slang --keep-hierarchy --top ugr_track rtl/ugr_pkg.sv -f rtl/ugr_ram.f rtl/ugr_track_hist.sv rtl/ugr_track_est.sv rtl/ugr_track.sv -f dv/macros/macros.f
hierarchy -top ugr_track
blackbox ugr_ram_1r1w$* ugr_ram_sp$* ugr_track_hist$*
hierarchy -top ugr_track
proc
flatten
cd ugr_track
rename ports_open_q ports_open
rename u_est.live_q u_est.live
rename u_est.obs_valid_s1 u_est.valid_o1
rename u_est.obs_s1 u_est.obs_o1
rename u_est.obs_valid_s2 u_est.valid_o2
rename u_est.obs_s2 u_est.obs_o2
rename u_est.obs_valid_s3 u_est.valid_o3
rename u_est.obs_tag_s3 u_est.tag_o3
rename u_est.obs_record_s3 u_est.record_o3
rename u_est.obs_record_s4 u_est.record_o4
rename u_est.forward_s3_s2 u_est.forward_o3_r2
rename u_est.forward_s4_s2 u_est.forward_o4_r2
rename u_est.est_valid_s2 u_est.valid_e2
rename u_est.est_tag_s2 u_est.tag_e2
rename u_est.est_live_s2 u_est.live_e2
rename u_est.est_cfg_s2 u_est.cfg_e2
rename u_est.est_cols_s2 u_est.cols_e2
rename u_est.est_valid_s3 u_est.valid_e3
rename u_est.est_tag_s3 u_est.tag_e3
rename u_est.est_live_s3 u_est.live_e3
rename u_est.est_cfg_s3 u_est.cfg_e3
rename u_est.est_best_s3 u_est.best_e3
rename u_est.est_spread_s3 u_est.diff_e3
rename u_est.est_excess_magnitude_s3 u_est.excess_abs_e3
rename u_est.est_excess_neg_s3 u_est.excess_neg_e3
rename u_est.est_excess_pos_s3 u_est.excess_pos_e3
rename u_est.est_valid_s4 u_est.valid_e4
rename u_est.est_tag_s4 u_est.tag_e4
rename u_est.est_live_s4 u_est.live_e4
rename u_est.est_limit_s4 u_est.limit_e4
rename u_est.est_best_s4 u_est.best_e4
rename u_est.est_ones_move_s4 u_est.ones_move_e4
rename u_est.est_excess_neg_s4 u_est.excess_neg_e4
rename u_est.est_excess_pos_s4 u_est.excess_pos_e4
rename u_est.est_syn_move_s4 u_est.syn_move_e4
rename u_est.est_valid_s5 u_est.valid_e5
rename u_est.est_tag_s5 u_est.tag_e5
rename u_est.est_live_s5 u_est.live_e5
rename u_est.est_best_s5 u_est.best_e5
rename u_est.est_move_s5 u_est.move_e5
cd ..
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
timeout 600
