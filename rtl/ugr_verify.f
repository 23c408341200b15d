rtl/ugr_pkg.sv
rtl/ugr_fifo.sv
rtl/ugr_verify_crc.sv
rtl/ugr_verify_syndrome.sv
rtl/ugr_verify_stats.sv
rtl/ugr_verify.sv
