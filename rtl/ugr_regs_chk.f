-f rtl/ugr_ram_chk.f
rtl/ugr_regs_chk.sv
