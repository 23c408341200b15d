# base: 8dacb1e
[gold]
read_slang --keep-hierarchy --top ugr_ms_load rtl/ugr_pkg.sv rtl/ugr_line_pkg.sv rtl/ugr_ms_pkg.sv -f rtl/ugr_ram.f build/equiv/8dacb1e/rtl/ugr_ms_load.sv -f dv/macros/macros.f
hierarchy -top ugr_ms_load
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_ms_load
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_ms_load rtl/ugr_pkg.sv rtl/ugr_line_pkg.sv rtl/ugr_ms_pkg.sv -f rtl/ugr_ram.f rtl/ugr_ms_load.sv -f dv/macros/macros.f
hierarchy -top ugr_ms_load
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_ms_load
proc
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

# abc merges the equal structure of gold and gate before it searches, which keeps the large
# partitions of unchanged logic quick.
[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 2
