rtl/ugr_pkg.sv
-f rtl/ugr_ram.f
rtl/ugr_sbuf_fifo.sv
rtl/ugr_sbuf_freelist.sv
rtl/ugr_sbuf_segs.sv
rtl/ugr_sbuf_port.sv
rtl/ugr_sbuf_rd.sv
rtl/ugr_sbuf_soft_rd.sv
rtl/ugr_sbuf.sv
