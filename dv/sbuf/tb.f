-f rtl/ugr_sbuf.f
rtl/ugr_llr.sv
-f rtl/ugr_sbuf_chk.f
rtl/ugr_llr_chk.sv
-f dv/macros/macros.f
dv/sbuf/tb_sbuf.sv
