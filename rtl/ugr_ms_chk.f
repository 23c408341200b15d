-f rtl/ugr_ram_chk.f
rtl/ugr_drain_fifo_chk.sv
rtl/ugr_ms_chk.sv
rtl/ugr_ms_issue_chk.sv
rtl/ugr_ms_qfifo_chk.sv
rtl/ugr_ms_phase1_chk.sv
rtl/ugr_ms_phase2_chk.sv
