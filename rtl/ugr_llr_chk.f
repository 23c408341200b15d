rtl/ugr_chk_arm.sv
rtl/ugr_llr_chk.sv
