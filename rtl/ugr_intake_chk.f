-f rtl/ugr_ram_chk.f
rtl/ugr_intake_chk.sv
