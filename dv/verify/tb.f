-f rtl/ugr_verify.f
-f rtl/ugr_verify_chk.f
dv/verify/tb_verify.sv
