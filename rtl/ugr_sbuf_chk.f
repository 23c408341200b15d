-f rtl/ugr_ram_chk.f
rtl/ugr_sbuf_freelist_chk.sv
rtl/ugr_sbuf_segs_chk.sv
rtl/ugr_sbuf_port_chk.sv
rtl/ugr_sbuf_chk.sv
