[options]
# Descriptors of one RE (MAX_FORMAL_RE in the harness), the shortest symbol, so that a
# close-out ends well inside the depth.
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_ing tbr_pkg.sv tbr_fifo.sv tbr_ing_out.sv tbr_ing.sv tbr_fv_ing.sv
prep -top tbr_fv_ing

[files]
rtl/tbr_pkg.sv
rtl/tbr_fifo.sv
rtl/tbr_ing_out.sv
rtl/tbr_ing.sv
dv/formal/tbr_fv_ing.sv
