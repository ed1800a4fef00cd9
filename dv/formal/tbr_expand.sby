[tasks]
small
large

[options]
# Both builds at their own widths.
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_expand tbr_pkg.sv tbr_srch_pkg.sv tbr_srch_expand.sv tbr_fv_expand.sv
large: read_slang -D FORMAL --top tbr_fv_expand tbr_pkg.sv tbr_srch_pkg.sv tbr_srch_expand.sv tbr_fv_expand.sv
prep -top tbr_fv_expand

[files]
rtl/tbr_pkg.sv
rtl/tbr_srch_pkg.sv
rtl/tbr_srch_expand.sv
dv/formal/tbr_fv_expand.sv
