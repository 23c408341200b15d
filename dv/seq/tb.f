-f rtl/ugr_seq.f
-f rtl/ugr_seq_chk.f
-f dv/macros/macros.f
dv/seq/tb_seq.sv
