rtl/ugr_drain_fifo_chk.sv
