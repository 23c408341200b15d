-f rtl/ugr_cal.f
-f rtl/ugr_cal_chk.f
-f dv/macros/macros.f
dv/cal/tb_cal.sv
