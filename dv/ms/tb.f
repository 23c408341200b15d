-f rtl/ugr_ms.f
-f rtl/ugr_ms_chk.f
-f dv/macros/macros.f
dv/ms/tb_ms_code.sv
dv/ms/tb_ms_soft.sv
dv/ms/tb_ms.sv
