rtl/ugr_pkg.sv
-f rtl/ugr_ram.f
rtl/ugr_code_rom.sv
rtl/ugr_code_compile.sv
rtl/ugr_code_lists.sv
rtl/ugr_code_layers.sv
rtl/ugr_code.sv
