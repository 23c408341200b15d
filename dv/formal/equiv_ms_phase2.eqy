# base: 3e0a2b2
[gold]
read_slang --top ugr_ms_phase2 build/equiv/3e0a2b2/rtl/ugr_pkg.sv build/equiv/3e0a2b2/rtl/ugr_line_pkg.sv build/equiv/3e0a2b2/rtl/ugr_ms_pkg.sv build/equiv/3e0a2b2/rtl/ugr_ms_phase2.sv
hierarchy -top ugr_ms_phase2
proc
opt_clean
memory_map
opt_clean
async2sync

# The stages of phase 2 took the suffix _sN in place of _pN.
[gate]
read_slang --top ugr_ms_phase2 rtl/ugr_pkg.sv rtl/ugr_line_pkg.sv rtl/ugr_ms_pkg.sv rtl/ugr_ms_phase2.sv
hierarchy -top ugr_ms_phase2
proc
cd ugr_ms_phase2
rename changed_s3_q changed_p3_q
rename circ_s2_q circ_p2_q
rename hard_s2_q hard_p2_q
rename iter_last_s2_q iter_last_p2_q
rename iter_last_s3_q iter_last_p3_q
rename iter_s2_q iter_p2_q
rename iter_s3_q iter_p3_q
rename layer_end_s2_q layer_end_p2_q
rename layer_end_s3_q layer_end_p3_q
rename layer_start_s2_q layer_start_p2_q
rename new_dec_s2_q new_dec_p2_q
rename new_groups_s3_q new_groups_p3_q
rename new_sum_s4_q new_sum_p4_q
rename old_dec_s2_q old_dec_p2_q
rename old_groups_s3_q old_groups_p3_q
rename old_sum_s4_q old_sum_p4_q
rename post_s2_q post_p2_q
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
