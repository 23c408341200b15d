rtl/ugr_pkg.sv
rtl/ugr_fifo.sv
rtl/ugr_drain_fifo.sv
