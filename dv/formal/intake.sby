[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ugr_intake_fv ugr_pkg.sv ugr_fv_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake.sv ugr_intake_fv_tags.sv ugr_intake_fv.sv
prep -top ugr_intake_fv

[files]
rtl/ugr_pkg.sv
dv/formal/ugr_fv_pkg.sv
rtl/ugr_ram_pkg.sv
rtl/ugr_ram_1r1w.sv
rtl/ugr_intake_queue.sv
rtl/ugr_intake.sv
dv/formal/ugr_intake_fv_tags.sv
dv/formal/ugr_intake_fv.sv
