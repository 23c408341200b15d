rtl/ugr_pkg.sv
rtl/ugr_line_pkg.sv
rtl/ugr_ms_pkg.sv
-f rtl/ugr_ram.f
rtl/ugr_ms_post.sv
rtl/ugr_ms_load.sv
rtl/ugr_ms_issue.sv
rtl/ugr_ms_phase1.sv
rtl/ugr_ms_qfifo.sv
rtl/ugr_ms_phase2.sv
rtl/ugr_ms_dec.sv
rtl/ugr_drain_fifo.sv
rtl/ugr_drain.sv
rtl/ugr_ms_drain.sv
rtl/ugr_ms.sv
