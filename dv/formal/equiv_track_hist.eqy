# base: 3e0a2b2
# The lookup response fields are now reset, so the rsp output is left out on both sides and the
# rest of the unit is compared.
[gold]
read_slang --keep-hierarchy --top ugr_track_hist build/equiv/3e0a2b2/rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_track_hist.sv -f dv/macros/macros.f
hierarchy -top ugr_track_hist
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_track_hist
proc
delete -port ugr_track_hist/w:rsp
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_track_hist rtl/ugr_pkg.sv -f rtl/ugr_ram.f rtl/ugr_track_hist.sv -f dv/macros/macros.f
hierarchy -top ugr_track_hist
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_track_hist
proc
delete -port ugr_track_hist/w:rsp
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
timeout 600
