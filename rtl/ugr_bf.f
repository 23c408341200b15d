rtl/ugr_pkg.sv
rtl/ugr_line_pkg.sv
rtl/ugr_bf_pkg.sv
-f rtl/ugr_ram.f
rtl/ugr_bf_buf.sv
rtl/ugr_bf_load.sv
rtl/ugr_bf_dec.sv
rtl/ugr_drain_fifo.sv
rtl/ugr_drain.sv
rtl/ugr_bf_drain.sv
rtl/ugr_bf.sv
