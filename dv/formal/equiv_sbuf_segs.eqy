# base: 3e0a2b2
[gold]
read_slang --keep-hierarchy --top ugr_sbuf_segs build/equiv/3e0a2b2/rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_sbuf_freelist.sv build/equiv/3e0a2b2/rtl/ugr_sbuf_fifo.sv build/equiv/3e0a2b2/rtl/ugr_sbuf_segs.sv -f dv/macros/macros.f
hierarchy -top ugr_sbuf_segs
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_sbuf_segs
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_sbuf_segs rtl/ugr_pkg.sv -f rtl/ugr_ram.f rtl/ugr_sbuf_freelist.sv rtl/ugr_sbuf_fifo.sv rtl/ugr_sbuf_segs.sv -f dv/macros/macros.f
hierarchy -top ugr_sbuf_segs
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_sbuf_segs
proc
cd ugr_sbuf_segs
rename fill_active_q fill_active
rename fill_index_q fill_index
rename fill_map_q fill_map
rename fill_segs_q fill_segs
rename fill_tag_q fill_tag
rename held_q held
rename release_count_q release_count
rename reserved_count_q reserved_count
rename walk_active_q walk_active
rename walk_index_q walk_index
rename walk_load_q walk_load
rename walk_map_q walk_map
rename walk_segs_q walk_segs
rename walk_tag_q walk_tag
cd
cd ugr_sbuf_freelist$ugr_sbuf_segs.u_freelist
rename in_count_q in_count
rename in_ids_q in_ids
rename init_busy_q init_busy
rename init_word_q init_word
rename out_count_q out_count
rename out_ids_q out_ids
rename rd_ptr_q rd_ptr
rename refill_inflight_q refill_inflight
rename words_q words
rename wr_ptr_q wr_ptr
cd
cd ugr_sbuf_fifo$ugr_sbuf_segs.u_fill_queue
rename inflight_q inflight
rename rd_ptr_q rd_ptr
rename stored_q stored
rename wr_ptr_q wr_ptr
cd
cd ugr_sbuf_fifo$ugr_sbuf_segs.u_release_queue
rename inflight_q inflight
rename rd_ptr_q rd_ptr
rename stored_q stored
rename wr_ptr_q wr_ptr
cd
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

# The gate side gives the renamed flops their old names back, so that every flop is matched.
[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 2
