# base: 3e0a2b2
# equiv_drain_ms with rst_n held high on both sides, so the reset that the shared drain adds to
# inflight_place_q is left out.
[gold]
read_slang --top ugr_ms_drain build/equiv/3e0a2b2/rtl/ugr_pkg.sv build/equiv/3e0a2b2/rtl/ugr_line_pkg.sv build/equiv/3e0a2b2/rtl/ugr_ms_pkg.sv build/equiv/3e0a2b2/rtl/ugr_drain_fifo.sv build/equiv/3e0a2b2/rtl/ugr_ms_drain.sv
hierarchy -top ugr_ms_drain
proc
flatten
delete -port ugr_ms_drain/rst_n
cd ugr_ms_drain
connect -set rst_n 1'1
cd ..
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --top ugr_ms_drain rtl/ugr_pkg.sv rtl/ugr_line_pkg.sv rtl/ugr_ms_pkg.sv rtl/ugr_fifo.sv rtl/ugr_drain_fifo.sv rtl/ugr_drain.sv rtl/ugr_ms_drain.sv
hierarchy -top ugr_ms_drain
proc
flatten
delete -port ugr_ms_drain/rst_n
cd ugr_ms_drain
connect -set rst_n 1'1
rename u_drain.busy_q busy_q
rename u_drain.tag_q tag_q
rename u_drain.slot_q slot_q
rename u_drain.age_q age_q
rename u_drain.last_pair_q last_pair_q
rename u_drain.cols_odd_q cols_odd_q
rename u_drain.rd_pair_q rd_pair_q
rename u_drain.rd_done_q rd_done_q
rename u_drain.land_valid_q inflight_q
rename u_drain.land_place_q inflight_place_q
rename land_frame_q inflight_frame_q
rename land_data push_data
rename u_drain.u_fifo.u_fifo.entries_q u_fifo.fifo_q
rename u_drain.u_fifo.u_fifo.head_q u_fifo.head_q
rename u_drain.u_fifo.u_fifo.tail_q u_fifo.tail_q
rename u_drain.u_fifo.u_fifo.count_q u_fifo.count_q
rename -hide w:u_drain.*
cd ..
opt_clean
memory_map
opt_clean
async2sync

# The done pulse reads the last flag of the FIFO head, which the gate shares with the stream
# output, so the two are proved in one partition.
[partition ugr_ms_drain]
merge drain_pool_done_valid ms_verify_dec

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
