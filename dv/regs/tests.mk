TESTS += regs

regs_TOP := ugr_regs_tb
regs_SEEDS := 1 2 3

# ugr_regs and ugr_code joined as in ugr_top, for the commit cycle counts with and without the
# compile
TESTS += regs_code

regs_code_TOP := ugr_regs_code_tb
regs_code_F := dv/regs/regs_code.f
regs_code_SEEDS := 1 2 3
regs_code_FLAGS := -CFLAGS -O0
