[tasks]
order
progress
epoch
cover
cover_swap

[options]
order: mode bmc
order: depth 9
progress: mode bmc
progress: depth 11
epoch: mode bmc
epoch: depth 15
cover: mode cover
cover: depth 9
cover_swap: mode cover
cover_swap: depth 11

[engines]
order: abc bmc3
progress: abc bmc3
epoch: abc bmc3
cover: smtbmc boolector
cover_swap: smtbmc boolector

[script]
order: read_slang -G GROUP=1 --top ugr_intake_epoch_fv ugr_pkg.sv ugr_fv_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake.sv ugr_regs_epoch.sv ugr_intake_fv_tags.sv ugr_intake_epoch_fv.sv
progress: read_slang -G GROUP=2 --top ugr_intake_epoch_fv ugr_pkg.sv ugr_fv_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake.sv ugr_regs_epoch.sv ugr_intake_fv_tags.sv ugr_intake_epoch_fv.sv
epoch: read_slang -G GROUP=3 --top ugr_intake_epoch_fv ugr_pkg.sv ugr_fv_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake.sv ugr_regs_epoch.sv ugr_intake_fv_tags.sv ugr_intake_epoch_fv.sv
cover_swap: read_slang -G GROUP=3 --top ugr_intake_epoch_fv ugr_pkg.sv ugr_fv_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake.sv ugr_regs_epoch.sv ugr_intake_fv_tags.sv ugr_intake_epoch_fv.sv
cover: read_slang --top ugr_intake_epoch_fv ugr_pkg.sv ugr_fv_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_intake_queue.sv ugr_intake.sv ugr_regs_epoch.sv ugr_intake_fv_tags.sv ugr_intake_epoch_fv.sv
prep -top ugr_intake_epoch_fv

[files]
rtl/ugr_pkg.sv
dv/formal/ugr_fv_pkg.sv
rtl/ugr_ram_pkg.sv
rtl/ugr_ram_1r1w.sv
rtl/ugr_intake_queue.sv
rtl/ugr_intake.sv
rtl/ugr_regs_epoch.sv
dv/formal/ugr_intake_fv_tags.sv
dv/formal/ugr_intake_epoch_fv.sv
