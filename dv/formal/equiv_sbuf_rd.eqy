# base: 3e0a2b2
[gold]
read_slang --top ugr_sbuf_rd build/equiv/3e0a2b2/rtl/ugr_pkg.sv build/equiv/3e0a2b2/rtl/ugr_sbuf_req_queue.sv build/equiv/3e0a2b2/rtl/ugr_sbuf_rd.sv
hierarchy -top ugr_sbuf_rd
proc
flatten
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --top ugr_sbuf_rd rtl/ugr_pkg.sv rtl/ugr_fifo.sv rtl/ugr_sbuf_rd.sv
hierarchy -top ugr_sbuf_rd
proc
flatten
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

# The request queue keeps its state under other names, so its partition is proved by pdr.
[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 2
