[tasks]
small
large

[options]
# Both builds at their own engine counts, because the fairness bound is NUM_ENGINES. The
# strengthening assertions of the arbitration checker and of the stale model make the
# induction close at depth 2.
mode prove
depth 2

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_llr tbr_pkg.sv tbr_llr_pkg.sv tbr_fifo.sv tbr_llr_leaf.sv tbr_llr_bit.sv tbr_llr.sv tbr_fv_llr_arb.sv tbr_fv_llr.sv
large: read_slang -D FORMAL --top tbr_fv_llr tbr_pkg.sv tbr_llr_pkg.sv tbr_fifo.sv tbr_llr_leaf.sv tbr_llr_bit.sv tbr_llr.sv tbr_fv_llr_arb.sv tbr_fv_llr.sv
prep -top tbr_fv_llr

[files]
rtl/tbr_pkg.sv
rtl/tbr_llr_pkg.sv
rtl/tbr_fifo.sv
rtl/tbr_llr_leaf.sv
rtl/tbr_llr_bit.sv
rtl/tbr_llr.sv
dv/formal/tbr_fv_llr_arb.sv
dv/formal/tbr_fv_llr.sv
