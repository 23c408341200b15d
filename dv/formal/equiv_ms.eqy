# base: 3e0a2b2
[gold]
read_slang --top ugr_ms --blackboxed-module ugr_ms_post --blackboxed-module ugr_ms_load --blackboxed-module ugr_ms_dec --blackboxed-module ugr_ms_drain build/equiv/3e0a2b2/rtl/ugr_pkg.sv build/equiv/3e0a2b2/rtl/ugr_line_pkg.sv build/equiv/3e0a2b2/rtl/ugr_ms_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_ms_post.sv build/equiv/3e0a2b2/rtl/ugr_ms_load.sv build/equiv/3e0a2b2/rtl/ugr_ms_issue.sv build/equiv/3e0a2b2/rtl/ugr_ms_phase1.sv build/equiv/3e0a2b2/rtl/ugr_ms_qfifo.sv build/equiv/3e0a2b2/rtl/ugr_ms_phase2.sv build/equiv/3e0a2b2/rtl/ugr_ms_dec.sv build/equiv/3e0a2b2/rtl/ugr_drain_fifo.sv build/equiv/3e0a2b2/rtl/ugr_ms_drain.sv build/equiv/3e0a2b2/rtl/ugr_ms.sv -f dv/macros/macros.f
hierarchy -top ugr_ms
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --top ugr_ms --blackboxed-module ugr_ms_post --blackboxed-module ugr_ms_load --blackboxed-module ugr_ms_dec --blackboxed-module ugr_ms_drain -f rtl/ugr_ms.f -f dv/macros/macros.f
hierarchy -top ugr_ms
proc
flatten
cd ugr_ms
rename u_queue.entries_q queue_q
rename u_queue.head_q queue_head_q
rename u_queue.tail_q queue_tail_q
rename u_queue.count_q queue_count_q
rename -hide w:u_queue.*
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
