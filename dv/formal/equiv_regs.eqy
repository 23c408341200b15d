# base: 3e0a2b2
[gold]
read_slang --keep-hierarchy --top ugr_regs build/equiv/3e0a2b2/rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_regs_epoch.sv build/equiv/3e0a2b2/rtl/ugr_regs_tables.sv build/equiv/3e0a2b2/rtl/ugr_regs_events.sv build/equiv/3e0a2b2/rtl/ugr_regs_apb.sv build/equiv/3e0a2b2/rtl/ugr_regs.sv -f dv/macros/macros.f
hierarchy -top ugr_regs
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_regs
proc
flatten
cd ugr_regs
rename u_epoch.admit_s1 u_epoch.admit_s1_q
rename u_epoch.admit_slot_s1 u_epoch.admit_slot_s1_q
rename u_epoch.dec_s1 u_epoch.live_dec_s1_q
rename u_epoch.dec_slot_s1 u_epoch.live_dec_slot_s1_q
rename u_tables.copy_wr_s1 u_tables.copy_s1_write_q
rename u_tables.copy_llr_s1 u_tables.copy_s1_llr_q
rename u_tables.copy_index_s1 u_tables.copy_s1_index_q
rename u_tables.apb_llr_s1 u_tables.apb_s1_llr_q
rename u_tables.apb_half_s1 u_tables.apb_s1_half_q
rename u_tables.retry_rd_s1 u_tables.retry_s1_valid_q
rename u_tables.llr_rd_s1 u_tables.llr_s1_valid_q
cd ..
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_regs -f rtl/ugr_regs.f -f dv/macros/macros.f
hierarchy -top ugr_regs
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_regs
proc
flatten
opt_clean
memory_map
opt_clean
async2sync

# The submodule ports that flattening leaves as aliases of one top-level net are left
# unmatched, because eqy takes two names of one net as a conflict.
[match *]
gold-nomatch u_*.clk
gold-nomatch u_*.rst_n

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 2
