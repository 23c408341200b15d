# base: 3e0a2b2
[gold]
read_slang --top ugr_bf --blackboxed-module ugr_bf_buf --blackboxed-module ugr_bf_load --blackboxed-module ugr_bf_dec --blackboxed-module ugr_bf_drain build/equiv/3e0a2b2/rtl/ugr_pkg.sv build/equiv/3e0a2b2/rtl/ugr_line_pkg.sv build/equiv/3e0a2b2/rtl/ugr_bf_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_bf_buf.sv build/equiv/3e0a2b2/rtl/ugr_bf_load.sv build/equiv/3e0a2b2/rtl/ugr_bf_dec.sv build/equiv/3e0a2b2/rtl/ugr_drain_fifo.sv build/equiv/3e0a2b2/rtl/ugr_bf_drain.sv build/equiv/3e0a2b2/rtl/ugr_bf.sv -f dv/macros/macros.f
hierarchy -top ugr_bf
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --top ugr_bf --blackboxed-module ugr_bf_buf --blackboxed-module ugr_bf_load --blackboxed-module ugr_bf_dec --blackboxed-module ugr_bf_drain -f rtl/ugr_bf.f -f dv/macros/macros.f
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

# The submodules stay black boxes, which sby cannot take, so only the sat strategy is used.
[strategy sat]
use sat
depth 2
