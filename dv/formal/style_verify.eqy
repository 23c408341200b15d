# base: 8dacb1e
[gold]
read_slang --keep-hierarchy --top ugr_verify rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/8dacb1e/rtl/ugr_verify_crc.sv build/equiv/8dacb1e/rtl/ugr_verify_syndrome.sv build/equiv/8dacb1e/rtl/ugr_verify_stats.sv build/equiv/8dacb1e/rtl/ugr_verify.sv -f dv/macros/macros.f
hierarchy -top ugr_verify
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_verify
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_verify -f rtl/ugr_verify.f -f dv/macros/macros.f
hierarchy -top ugr_verify
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_verify
proc
opt_clean
memory_map
opt_clean
async2sync

# The last flag of the first stage is now loaded from the take and the last beat, so the wire that
# combined them before is left unmatched.
[match ugr_verify]
gold-nomatch take_last
gate-nomatch take_last

# The wide input mux and write port would otherwise be split into one partition per bit.
[collect ugr_verify]
join in_pair
join verify_out_wr

# sat proves the many small partitions quickly, and abc pdr takes any that it leaves open.
[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
timeout 600
