TESTS += seq

seq_TOP := tb_seq
seq_SEEDS := 1 2 3
seq_TIMEOUT := 300
