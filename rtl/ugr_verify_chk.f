rtl/ugr_verify_chk.sv
rtl/ugr_verify_stats_chk.sv
