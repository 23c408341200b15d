TESTS += sbuf
sbuf_TOP := tb_sbuf
sbuf_SEEDS := 1 2 3
sbuf_TIMEOUT := 300
