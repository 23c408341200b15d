rtl/ugr_pkg.sv
rtl/ugr_llr.sv
