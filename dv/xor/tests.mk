TESTS += tb_xor
tb_xor_TOP := tb_xor
tb_xor_F := dv/xor/tb.f
tb_xor_SEEDS := 1 2 3 4
