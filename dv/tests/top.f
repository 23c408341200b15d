-f rtl/ugr_top.f
-f rtl/ugr_top_chk.f
-f dv/macros/macros.f
dv/tb/ugr_tb_pkg.sv
dv/tb/ugr_tb_chk.sv
dv/tb/ugr_tb_seq_bfm.sv
dv/tb/ugr_tb_apb.sv
dv/tb/ugr_tb_dram.sv
dv/tb/ugr_tb_req.sv
dv/tb/ugr_tb_scoreboard.sv
dv/tb/ugr_tb_harness.sv
dv/tests/ugr_top_test.sv
