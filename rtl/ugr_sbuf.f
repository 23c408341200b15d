rtl/ugr_pkg.sv
rtl/ugr_ram_pkg.sv
rtl/ugr_ram_sp.sv
rtl/ugr_ram_sp_macro.sv
rtl/ugr_ram_1r1w.sv
rtl/ugr_ram_1r1w_macro.sv
rtl/ugr_sbuf_fifo.sv
rtl/ugr_sbuf_freelist.sv
rtl/ugr_sbuf_segs.sv
rtl/ugr_sbuf_port.sv
rtl/ugr_sbuf_req_queue.sv
rtl/ugr_sbuf_rd.sv
rtl/ugr_sbuf_soft_rd.sv
rtl/ugr_sbuf.sv
