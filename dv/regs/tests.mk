TESTS += regs

regs_TOP := ugr_regs_tb
regs_SEEDS := 1 2 3
