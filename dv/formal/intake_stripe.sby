[tasks]
targets
mixed
cover

[options]
targets: mode bmc
targets: depth 13
mixed: mode bmc
mixed: depth 9
cover: mode cover
cover: depth 12

[engines]
targets: smtbmc yices
mixed: smtbmc yices
cover: smtbmc boolector

[script]
targets: read_slang -G TARGETS_ONLY=1 --top ugr_intake_stripe_fv ugr_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake.sv ugr_intake_stripe_fv.sv
mixed: read_slang --top ugr_intake_stripe_fv ugr_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake.sv ugr_intake_stripe_fv.sv
cover: read_slang --top ugr_intake_stripe_fv ugr_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake.sv ugr_intake_stripe_fv.sv
prep -top ugr_intake_stripe_fv

[files]
rtl/ugr_pkg.sv
rtl/ugr_ram_pkg.sv
rtl/ugr_ram_1r1w.sv
rtl/ugr_intake_queue.sv
rtl/ugr_intake.sv
dv/formal/ugr_intake_stripe_fv.sv
