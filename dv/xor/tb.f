-f rtl/ugr_xor.f
-f rtl/ugr_xor_chk.f
-f dv/macros/macros.f
dv/xor/tb_xor.sv
