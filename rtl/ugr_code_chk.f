rtl/ugr_code_chk.sv
