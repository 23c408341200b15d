-f rtl/ugr_ram.f
-f rtl/ugr_ram_chk.f
-f dv/macros/macros.f
dv/ram/ugr_ram_1r1w_bench.sv
dv/ram/ugr_ram_1r1w_tb.sv
