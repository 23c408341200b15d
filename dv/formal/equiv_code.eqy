# base: 3e0a2b2
[gold]
read_slang --keep-hierarchy --top ugr_code build/equiv/3e0a2b2/rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_code_rom.sv build/equiv/3e0a2b2/rtl/ugr_code_compile.sv build/equiv/3e0a2b2/rtl/ugr_code_lists.sv build/equiv/3e0a2b2/rtl/ugr_code_layers.sv build/equiv/3e0a2b2/rtl/ugr_code.sv -f dv/macros/macros.f
hierarchy -top ugr_code
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_code
proc
flatten
cd ugr_code
rename u_layers.rd_valid_s1 u_layers.rd_s1_valid_q
cd ..
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_code -f rtl/ugr_code.f -f dv/macros/macros.f
hierarchy -top ugr_code
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_code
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
