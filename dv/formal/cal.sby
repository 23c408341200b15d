[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top ugr_cal_fv --blackboxed-module fakeregfile_32x46 ugr_pkg.sv ugr_ram_pkg.sv ugr_ram_sp.sv ugr_ram_sp_macro.sv ugr_ram_1r1w.sv ugr_ram_1r1w_macro.sv ugr_macro_1r1w_model.sv fakeregfile_32x46.sv ugr_cal_log_rom.sv ugr_cal_count.sv ugr_cal_hist.sv ugr_cal_fit.sv ugr_cal.sv ugr_cal_fv.sv
prep -top ugr_cal_fv

[files]
rtl/ugr_pkg.sv
rtl/ugr_ram_pkg.sv
rtl/ugr_ram_sp.sv
rtl/ugr_ram_sp_macro.sv
rtl/ugr_ram_1r1w.sv
rtl/ugr_ram_1r1w_macro.sv
dv/macros/ugr_macro_1r1w_model.sv
dv/macros/fakeregfile_32x46.sv
rtl/ugr_cal_log_rom.sv
rtl/ugr_cal_count.sv
rtl/ugr_cal_hist.sv
rtl/ugr_cal_fit.sv
rtl/ugr_cal.sv
dv/formal/ugr_cal_fv.sv
