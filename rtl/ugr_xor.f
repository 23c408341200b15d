rtl/ugr_pkg.sv
rtl/ugr_xor.sv
