# base: 3e0a2b2
[gold]
read_slang --keep-hierarchy --top ugr_sbuf_fifo build/equiv/3e0a2b2/rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_sbuf_fifo.sv -f dv/macros/macros.f
hierarchy -top ugr_sbuf_fifo
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_sbuf_fifo
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_sbuf_fifo rtl/ugr_pkg.sv -f rtl/ugr_ram.f rtl/ugr_sbuf_fifo.sv -f dv/macros/macros.f
hierarchy -top ugr_sbuf_fifo
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_sbuf_fifo
proc
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

# The flops carry new names, so their partitions are proved by pdr rather than matched by name.
[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 2
