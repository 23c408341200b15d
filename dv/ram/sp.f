-f rtl/ugr_ram.f
-f rtl/ugr_ram_chk.f
-f dv/macros/macros.f
dv/ram/ugr_ram_sp_bench.sv
dv/ram/ugr_ram_sp_tb.sv
