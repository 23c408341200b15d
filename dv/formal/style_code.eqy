# base: 8dacb1e
[gold]
read_slang --keep-hierarchy --top ugr_code rtl/ugr_pkg.sv -f rtl/ugr_ram.f rtl/ugr_code_rom.sv build/equiv/8dacb1e/rtl/ugr_code_compile.sv build/equiv/8dacb1e/rtl/ugr_code_lists.sv build/equiv/8dacb1e/rtl/ugr_code_layers.sv build/equiv/8dacb1e/rtl/ugr_code.sv -f dv/macros/macros.f
hierarchy -top ugr_code
blackbox ugr_ram_1r1w$* ugr_ram_sp$* ugr_code_rom$*
hierarchy -top ugr_code
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_code -f rtl/ugr_code.f -f dv/macros/macros.f
hierarchy -top ugr_code
blackbox ugr_ram_1r1w$* ugr_ram_sp$* ugr_code_rom$*
hierarchy -top ugr_code
proc
opt_clean
memory_map
opt_clean
async2sync

# The first stage of the walks now holds its column while idle, which is read only with its valid
# bit. Both, and the nets that combine them, stay inside the partitions of their readers.
[match ugr_code.u_compile]
gold-nomatch s1_col_q
gate-nomatch s1_col_q
gold-nomatch s1_word
gate-nomatch s1_word
gold-nomatch s1_valid_q
gate-nomatch s1_valid_q

[match ugr_code.u_layers]
gold-nomatch s1_col_q
gate-nomatch s1_col_q
gold-nomatch count_hit
gate-nomatch count_hit
gold-nomatch count_en
gate-nomatch count_en
gold-nomatch write_hit
gate-nomatch write_hit
gold-nomatch s1_valid_q
gate-nomatch s1_valid_q

[collect *]
join *

# The sat strategy goes first, because its base case takes the unmatched flops from undefined
# initial values. A partition that it leaves open goes to abc pdr.
[strategy sat]
use sat
depth 4
timeout 60

[strategy pdr]
use sby
engine abc pdr
timeout 600
