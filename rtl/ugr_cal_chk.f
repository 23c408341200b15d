-f rtl/ugr_ram_chk.f
rtl/ugr_cal_chk.sv
