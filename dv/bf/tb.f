-f rtl/ugr_bf.f
-f rtl/ugr_bf_chk.f
-f dv/macros/macros.f
dv/bf/tb_bf_code.sv
dv/bf/tb_bf_sbuf.sv
dv/bf/tb_bf.sv
