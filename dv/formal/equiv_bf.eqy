# base: 3e0a2b2
[gold]
read_slang --top ugr_bf --blackboxed-module ugr_bf_buf --blackboxed-module ugr_bf_load --blackboxed-module ugr_bf_dec --blackboxed-module ugr_bf_drain build/equiv/3e0a2b2/rtl/ugr_pkg.sv build/equiv/3e0a2b2/rtl/ugr_line_pkg.sv build/equiv/3e0a2b2/rtl/ugr_bf_pkg.sv build/equiv/3e0a2b2/rtl/ugr_bf_buf.sv build/equiv/3e0a2b2/rtl/ugr_bf_load.sv build/equiv/3e0a2b2/rtl/ugr_bf_dec.sv build/equiv/3e0a2b2/rtl/ugr_bf_drain.sv build/equiv/3e0a2b2/rtl/ugr_bf.sv
hierarchy -top ugr_bf
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --top ugr_bf --blackboxed-module ugr_bf_buf --blackboxed-module ugr_bf_load --blackboxed-module ugr_bf_dec --blackboxed-module ugr_bf_drain rtl/ugr_pkg.sv rtl/ugr_line_pkg.sv rtl/ugr_bf_pkg.sv rtl/ugr_fifo.sv rtl/ugr_bf_buf.sv rtl/ugr_bf_load.sv rtl/ugr_bf_dec.sv rtl/ugr_bf_drain.sv rtl/ugr_bf.sv
hierarchy -top ugr_bf
proc
flatten
cd ugr_bf
rename u_wait_fifo.entries_q wait_fifo_q
rename u_wait_fifo.head_q wait_head_q
rename u_wait_fifo.tail_q wait_tail_q
rename u_wait_fifo.count_q wait_count_q
rename -hide w:u_wait_fifo.*
cd ..
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

# abc merges the equal structure of gold and gate before it searches, which keeps the wide
# partitions of unchanged datapath quick.
[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 2
