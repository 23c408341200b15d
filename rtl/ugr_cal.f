-f rtl/ugr_ram.f
rtl/ugr_pkg.sv
rtl/ugr_cal_log_rom.sv
rtl/ugr_cal_count.sv
rtl/ugr_cal_hist.sv
rtl/ugr_cal_fit.sv
rtl/ugr_cal.sv
