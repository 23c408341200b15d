rtl/ugr_chk_arm.sv
rtl/ugr_fifo_chk.sv
rtl/ugr_drain_fifo_chk.sv
