-f rtl/ugr_ram.f
-f rtl/ugr_ram_chk.f
dv/ram/ugr_reset_sync_tb.sv
