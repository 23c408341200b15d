TESTS += verify

verify_TOP := tb_verify
verify_SEEDS := 1 2 3
