-f rtl/ugr_ram_chk.f
rtl/ugr_xor_chk.sv
