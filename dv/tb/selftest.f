rtl/ugr_pkg.sv
dv/tb/ugr_tb_pkg.sv
dv/tb/ugr_tb_seq_bfm.sv
dv/tb/ugr_tb_dram.sv
dv/tb/ugr_tb_scoreboard.sv
dv/tb/ugr_tb_selftest.sv
