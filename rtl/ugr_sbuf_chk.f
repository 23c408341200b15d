rtl/ugr_ram_sp_chk.sv
rtl/ugr_ram_1r1w_chk.sv
rtl/ugr_sbuf_freelist_chk.sv
rtl/ugr_sbuf_segs_chk.sv
rtl/ugr_sbuf_port_chk.sv
rtl/ugr_sbuf_req_queue_chk.sv
rtl/ugr_sbuf_chk.sv
