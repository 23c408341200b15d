-f rtl/ugr_regs.f
-f rtl/ugr_regs_chk.f
-f dv/macros/macros.f
dv/regs/ugr_regs_tb.sv
