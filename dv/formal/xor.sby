[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top ugr_xor_fv ugr_pkg.sv ugr_xor_pkg.sv ugr_ram_pkg.sv ugr_ram_1r1w.sv ugr_fifo.sv ugr_xor_rebuild.sv ugr_xor.sv ugr_xor_fv.sv
prep -top ugr_xor_fv

[files]
rtl/ugr_pkg.sv
rtl/ugr_xor_pkg.sv
rtl/ugr_ram_pkg.sv
rtl/ugr_ram_1r1w.sv
rtl/ugr_fifo.sv
rtl/ugr_xor_rebuild.sv
rtl/ugr_xor.sv
dv/formal/ugr_xor_fv.sv
