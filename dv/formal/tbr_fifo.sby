[tasks]
depth4
depth3

[options]
# DEPTH 4 and 3 wrap the pointers at a power of two and at another count. Four data
# bits tell the tracked entry from the others.
mode prove
depth 6

[engines]
smtbmc yices

[script]
depth4: read_slang -D FORMAL -G DEPTH=4 --top tbr_fv_fifo tbr_fifo.sv tbr_fv_fifo.sv
depth3: read_slang -D FORMAL -G DEPTH=3 --top tbr_fv_fifo tbr_fifo.sv tbr_fv_fifo.sv
prep -top tbr_fv_fifo

[files]
rtl/tbr_fifo.sv
dv/formal/tbr_fv_fifo.sv
