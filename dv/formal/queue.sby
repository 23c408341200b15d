[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
prove: smtbmc yices

[script]
read_slang --top ugr_intake_queue_fv ugr_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake_queue_fv.sv
prep -top ugr_intake_queue_fv

[files]
rtl/ugr_pkg.sv
rtl/ugr_ram_pkg.sv
rtl/ugr_ram_1r1w.sv
rtl/ugr_intake_queue.sv
dv/formal/ugr_intake_queue_fv.sv
