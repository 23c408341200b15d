[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top ugr_regs_epoch_fv ugr_pkg.sv ugr_regs_epoch.sv ugr_regs_epoch_fv.sv
prep -top ugr_regs_epoch_fv

[files]
rtl/ugr_pkg.sv
rtl/ugr_regs_epoch.sv
dv/formal/ugr_regs_epoch_fv.sv
