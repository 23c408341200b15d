-f rtl/ugr_ram_chk.f
rtl/ugr_seq_chk.sv
