rtl/ugr_pkg.sv
rtl/ugr_seq_pkg.sv
-f rtl/ugr_ram.f
rtl/ugr_seq_age.sv
rtl/ugr_seq_pick.sv
rtl/ugr_seq_port.sv
rtl/ugr_seq_timer.sv
rtl/ugr_seq_read.sv
rtl/ugr_seq_track.sv
rtl/ugr_seq_slot.sv
rtl/ugr_seq_dispatch.sv
rtl/ugr_seq_cpl.sv
rtl/ugr_seq_stripe.sv
rtl/ugr_seq_ctx.sv
rtl/ugr_seq.sv
