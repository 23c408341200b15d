rtl/ugr_pkg.sv
rtl/ugr_xor_pkg.sv
-f rtl/ugr_ram.f
rtl/ugr_xor_rebuild.sv
rtl/ugr_xor.sv
