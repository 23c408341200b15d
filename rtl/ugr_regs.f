rtl/ugr_pkg.sv
-f rtl/ugr_ram.f
rtl/ugr_regs_epoch.sv
rtl/ugr_regs_tables.sv
rtl/ugr_regs_events.sv
rtl/ugr_regs_stripe.sv
rtl/ugr_regs_cal.sv
rtl/ugr_regs_apb.sv
rtl/ugr_regs.sv
