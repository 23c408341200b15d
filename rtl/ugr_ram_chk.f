rtl/ugr_chk_arm.sv
rtl/ugr_fifo_chk.sv
rtl/ugr_ram_sp_chk.sv
rtl/ugr_ram_1r1w_chk.sv
rtl/ugr_reset_sync_chk.sv
