# base: 3e0a2b2
[gold]
read_slang --keep-hierarchy --top ugr_sbuf_port build/equiv/3e0a2b2/rtl/ugr_pkg.sv -f rtl/ugr_ram.f build/equiv/3e0a2b2/rtl/ugr_sbuf_port.sv -f dv/macros/macros.f
hierarchy -top ugr_sbuf_port
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_sbuf_port
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_sbuf_port rtl/ugr_pkg.sv -f rtl/ugr_ram.f rtl/ugr_sbuf_port.sv -f dv/macros/macros.f
hierarchy -top ugr_sbuf_port
blackbox ugr_ram_1r1w$* ugr_ram_sp$*
hierarchy -top ugr_sbuf_port
proc
cd ugr_sbuf_port
rename event_s1_q event_s1
rename event_s1_valid_q event_s1_valid
rename event_s2_q event_s2
rename event_s2_valid_q event_s2_valid
rename failed_q failed
rename fields_last_beat_q fields_last_beat
rename fields_load_q fields_load
rename fields_soft_slot_q fields_soft_slot
rename fields_to_soft_q fields_to_soft
rename fields_valid_q fields_valid
rename flushing_q flushing
rename in_packet_q in_packet
rename last_strobe_q last_strobe
rename next_strobe_q next_strobe
rename outstanding_q outstanding
rename pkt_bad_q pkt_bad
rename pkt_beat_q pkt_beat
rename pkt_end_read_q pkt_end_read
rename pkt_mode_q pkt_mode
rename pkt_strobe_q pkt_strobe
rename pkt_tag_q pkt_tag
rename rd_ptr_q rd_ptr
rename row_map_q row_map
rename row_state_q row_state
rename slot_count_q slot_count
rename slot_ctl_q slot_ctl
rename slot_valid_q slot_valid
rename tag_gen_q tag_gen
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
