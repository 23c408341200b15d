rtl/ugr_chk_arm.sv
rtl/ugr_track_hist_chk.sv
rtl/ugr_track_est_chk.sv
rtl/ugr_track_chk.sv
