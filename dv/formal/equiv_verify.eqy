# base: 3e0a2b2
[gold]
read_slang --top ugr_verify build/equiv/3e0a2b2/rtl/ugr_pkg.sv build/equiv/3e0a2b2/rtl/ugr_verify_crc.sv build/equiv/3e0a2b2/rtl/ugr_verify_syndrome.sv build/equiv/3e0a2b2/rtl/ugr_verify_stats.sv build/equiv/3e0a2b2/rtl/ugr_verify.sv
hierarchy -top ugr_verify
proc
flatten
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --top ugr_verify rtl/ugr_pkg.sv rtl/ugr_fifo.sv rtl/ugr_verify_crc.sv rtl/ugr_verify_syndrome.sv rtl/ugr_verify_stats.sv rtl/ugr_verify.sv
hierarchy -top ugr_verify
proc
flatten
cd ugr_verify
rename u_queue.entries_q queue_q
rename u_queue.head_q queue_rd_q
rename u_queue.tail_q queue_wr_q
rename u_queue.count_q queue_count_q
rename -hide w:u_queue.*
cd ..
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

# abc merges the equal structure of gold and gate before it searches, which keeps the
# partitions of the unchanged submodules quick.
[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 2
