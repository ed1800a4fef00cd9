[tasks]
small
large

[options]
# Both builds with the 128-slot reorder pool they are built with.
mode prove
depth 4

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_disp_pool tbr_pkg.sv tbr_disp_pool.sv tbr_fv_disp_pool.sv
large: read_slang -D FORMAL --top tbr_fv_disp_pool tbr_pkg.sv tbr_disp_pool.sv tbr_fv_disp_pool.sv
prep -top tbr_fv_disp_pool

[files]
rtl/tbr_pkg.sv
rtl/tbr_disp_pool.sv
dv/formal/tbr_fv_disp_pool.sv
