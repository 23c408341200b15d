# base: 3e0a2b2
[gold]
read_slang --keep-hierarchy --top ugr_seq_slot build/equiv/3e0a2b2/rtl/ugr_pkg.sv build/equiv/3e0a2b2/rtl/ugr_seq_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_seq_pick.sv build/equiv/3e0a2b2/rtl/ugr_seq_slot.sv -f dv/macros/macros.f
hierarchy -top ugr_seq_slot
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_seq_slot
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_seq_slot rtl/ugr_pkg.sv rtl/ugr_seq_pkg.sv -f rtl/ugr_ram.f rtl/ugr_seq_pick.sv rtl/ugr_seq_slot.sv -f dv/macros/macros.f
hierarchy -top ugr_seq_slot
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_seq_slot
proc
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

# Only comments changed.
[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 2
