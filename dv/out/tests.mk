TESTS += tb_out

tb_out_F := dv/out/tb.f
tb_out_TOP := ugr_out_tb
tb_out_SEEDS := 1 2 3
