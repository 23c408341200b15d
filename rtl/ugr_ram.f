rtl/ugr_ram_pkg.sv
rtl/ugr_ram_sp.sv
rtl/ugr_ram_sp_macro.sv
rtl/ugr_ram_1r1w.sv
rtl/ugr_ram_1r1w_macro.sv
rtl/ugr_reset_sync.sv
rtl/ugr_fifo.sv
