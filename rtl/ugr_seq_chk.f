rtl/ugr_seq_chk.sv
