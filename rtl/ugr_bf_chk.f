-f rtl/ugr_ram_chk.f
rtl/ugr_drain_fifo_chk.sv
rtl/ugr_bf_chk.sv
