[gold]
read_slang --keep-hierarchy --top ugr_regs --blackboxed-module ugr_regs_epoch --blackboxed-module ugr_regs_tables --blackboxed-module ugr_regs_events rtl/ugr_pkg.sv -f rtl/ugr_ram.f rtl/ugr_regs_epoch.sv rtl/ugr_regs_tables.sv rtl/ugr_regs_events.sv build/regs_split/ugr_regs.sv -f dv/macros/macros.f
hierarchy -top ugr_regs
proc
opt_clean
memory_map
opt_clean
async2sync

[gate]
read_slang --keep-hierarchy --top ugr_regs --blackboxed-module ugr_regs_epoch --blackboxed-module ugr_regs_tables --blackboxed-module ugr_regs_events -f rtl/ugr_regs.f -f dv/macros/macros.f
hierarchy -top ugr_regs
proc
flatten
cd ugr_regs
rename u_apb.apb_state_q apb_state_q
rename u_apb.decode_q decode_q
rename u_apb.addr_q addr_q
rename u_apb.rdata_q rdata_q
rename u_apb.code_req_q code_req_q
rename u_apb.stat_wait_q stat_wait_q
rename -hide w:u_apb.*
cd ..
opt_clean
memory_map
opt_clean
async2sync

[strategy sat]
use sat
depth 2
