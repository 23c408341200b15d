rtl/ugr_chk_arm.sv
rtl/ugr_fifo_chk.sv
rtl/ugr_verify_chk.sv
rtl/ugr_verify_stats_chk.sv
