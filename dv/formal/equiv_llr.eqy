# base: 3e0a2b2
[gold]
read_slang --keep-hierarchy --top ugr_llr build/equiv/3e0a2b2/rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_llr.sv -f dv/macros/macros.f
hierarchy -top ugr_llr
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_llr
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_llr rtl/ugr_pkg.sv -f rtl/ugr_ram.f rtl/ugr_llr.sv -f dv/macros/macros.f
hierarchy -top ugr_llr
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_llr
proc
cd ugr_llr
rename chunk_count_q chunk_count
rename cols_total_q cols_total
rename group_count_q group_count
rename meta_q meta
rename meta_valid_q meta_valid
rename ones_total_q ones_total
rename pair_count_q pair_count
rename table_pending_q table_pending
rename table_row_q table_row
cd
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

# The gate side gives the renamed flops their old names back, so that every flop is matched.
[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 2
