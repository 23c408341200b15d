rtl/ugr_pkg.sv
rtl/ugr_drain_fifo.sv
