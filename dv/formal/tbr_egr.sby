[tasks]
small
large

[options]
# Both builds at their own sizes.
mode prove
depth 4

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_egr tbr_pkg.sv tbr_fifo.sv tbr_ram_1r1w.sv tbr_egr_lane.sv tbr_egr.sv tbr_fv_egr.sv
large: read_slang -D FORMAL --top tbr_fv_egr tbr_pkg.sv tbr_fifo.sv tbr_ram_1r1w.sv tbr_egr_lane.sv tbr_egr.sv tbr_fv_egr.sv
prep -top tbr_fv_egr

[files]
rtl/tbr_pkg.sv
rtl/tbr_fifo.sv
rtl/tbr_ram_1r1w.sv
rtl/tbr_egr_lane.sv
rtl/tbr_egr.sv
dv/formal/tbr_fv_egr.sv
