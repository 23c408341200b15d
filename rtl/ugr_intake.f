rtl/ugr_pkg.sv
-f rtl/ugr_ram.f
rtl/ugr_intake_queue.sv
rtl/ugr_intake.sv
