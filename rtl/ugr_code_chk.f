-f rtl/ugr_ram_chk.f
rtl/ugr_code_chk.sv
rtl/ugr_code_layers_chk.sv
