# base: 3e0a2b2
[gold]
read_slang --keep-hierarchy --top ugr_out build/equiv/3e0a2b2/rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_out.sv -f dv/macros/macros.f
hierarchy -top ugr_out
blackbox ugr_ram_1r1w$*
hierarchy -top ugr_out
proc
opt_clean
memory_map
opt_clean
async2sync

# The fifos are flattened and their registers take the old names, so every flop is matched by name.
[gate]
read_slang --keep-hierarchy --top ugr_out rtl/ugr_pkg.sv -f rtl/ugr_ram.f rtl/ugr_out.sv -f dv/macros/macros.f
hierarchy -top ugr_out
blackbox ugr_ram_1r1w$*
hierarchy -top ugr_out
proc
flatten
cd ugr_out
rename job_count_q job_count
rename job_tail_q tail_q
rename b_burst_q b_count_q
rename record_rd_tag_q rec_rd_tag_q
rename xfer_error_q xfer_err_q
rename u_w_fifo.entries_q wfifo_q
rename u_w_fifo.head_q wfifo_rd_q
rename u_w_fifo.tail_q wfifo_wr_q
rename u_w_fifo.count_q wfifo_count_q
rename g_chan[0].u_cpl_fifo.entries_q g_chan[0].cfifo_q
rename g_chan[0].u_cpl_fifo.head_q g_chan[0].cfifo_rd_q
rename g_chan[0].u_cpl_fifo.tail_q g_chan[0].cfifo_wr_q
rename g_chan[0].u_cpl_fifo.count_q g_chan[0].cfifo_count_q
rename g_chan[1].u_cpl_fifo.entries_q g_chan[1].cfifo_q
rename g_chan[1].u_cpl_fifo.head_q g_chan[1].cfifo_rd_q
rename g_chan[1].u_cpl_fifo.tail_q g_chan[1].cfifo_wr_q
rename g_chan[1].u_cpl_fifo.count_q g_chan[1].cfifo_count_q
rename g_chan[2].u_cpl_fifo.entries_q g_chan[2].cfifo_q
rename g_chan[2].u_cpl_fifo.head_q g_chan[2].cfifo_rd_q
rename g_chan[2].u_cpl_fifo.tail_q g_chan[2].cfifo_wr_q
rename g_chan[2].u_cpl_fifo.count_q g_chan[2].cfifo_count_q
rename g_chan[3].u_cpl_fifo.entries_q g_chan[3].cfifo_q
rename g_chan[3].u_cpl_fifo.head_q g_chan[3].cfifo_rd_q
rename g_chan[3].u_cpl_fifo.tail_q g_chan[3].cfifo_wr_q
rename g_chan[3].u_cpl_fifo.count_q g_chan[3].cfifo_count_q
rename -hide w:u_w_fifo.* w:g_chan*.u_cpl_fifo.*
cd ..
opt_clean
memory_map
opt_clean
async2sync

[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
timeout 600
