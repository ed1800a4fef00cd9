[tasks]
small
large

[options]
# Both builds at their own engine counts.
mode prove
depth 2

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_disp tbr_pkg.sv tbr_fifo.sv tbr_ram_1r1w.sv tbr_disp_queue.sv tbr_disp_pool.sv tbr_disp.sv tbr_fv_disp.sv
large: read_slang -D FORMAL --top tbr_fv_disp tbr_pkg.sv tbr_fifo.sv tbr_ram_1r1w.sv tbr_disp_queue.sv tbr_disp_pool.sv tbr_disp.sv tbr_fv_disp.sv
prep -top tbr_fv_disp

[files]
rtl/tbr_pkg.sv
rtl/tbr_fifo.sv
rtl/tbr_ram_1r1w.sv
rtl/tbr_disp_queue.sv
rtl/tbr_disp_pool.sv
rtl/tbr_disp.sv
dv/formal/tbr_fv_disp.sv
