rtl/ugr_intake_chk.sv
