rtl/ugr_llr_chk.sv
