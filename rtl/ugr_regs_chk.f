rtl/ugr_regs_chk.sv
