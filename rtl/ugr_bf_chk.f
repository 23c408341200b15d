rtl/ugr_bf_chk.sv
