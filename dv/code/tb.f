-f rtl/ugr_code.f
-f rtl/ugr_code_chk.f
-f dv/macros/macros.f
dv/code/tb_code.sv
