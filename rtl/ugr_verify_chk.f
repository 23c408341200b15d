rtl/ugr_verify_chk.sv
