-f rtl/ugr_intake.f
-f rtl/ugr_intake_chk.f
-f dv/macros/macros.f
dv/intake/ugr_intake_tb.sv
