rtl/ugr_pkg.sv
-f rtl/ugr_ram.f
-f rtl/ugr_ram_chk.f
-f dv/macros/macros.f
rtl/ugr_out.sv
rtl/ugr_out_chk.sv
dv/out/ugr_out_tb.sv
