rtl/ugr_pkg.sv
-f rtl/ugr_ram.f
rtl/ugr_regs_epoch.sv
rtl/ugr_regs_tables.sv
rtl/ugr_regs_events.sv
rtl/ugr_regs_stripe.sv
rtl/ugr_regs_cal.sv
rtl/ugr_regs_apb.sv
rtl/ugr_regs.sv
rtl/ugr_code_rom.sv
rtl/ugr_code_compile.sv
rtl/ugr_code_lists.sv
rtl/ugr_code_layers.sv
rtl/ugr_code.sv
-f rtl/ugr_ram_chk.f
rtl/ugr_regs_chk.sv
rtl/ugr_code_chk.sv
rtl/ugr_code_layers_chk.sv
-f dv/macros/macros.f
dv/regs/ugr_regs_code_tb.sv
