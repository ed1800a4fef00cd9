[tasks]
small build_small bmc bit_level
large build_large bmc word_level
cover_small build_small cover word_level

[options]
# Caps up to 6 (CAP_LIMIT in the harness) with the builds' own lists. The depths are the
# proof's bounds.
bmc: mode bmc
cover: mode cover
small: depth 20
large: depth 16
cover: depth 40

[engines]
bit_level: abc bmc3
word_level: smtbmc yices

[script]
build_small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_srch tbr_pkg.sv tbr_srch_pkg.sv tbr_list_level.sv tbr_list.sv tbr_fv_srch_expand.sv tbr_srch.sv tbr_fv_srch.sv
build_large: read_slang -D FORMAL --top tbr_fv_srch tbr_pkg.sv tbr_srch_pkg.sv tbr_list_level.sv tbr_list.sv tbr_fv_srch_expand.sv tbr_srch.sv tbr_fv_srch.sv
prep -top tbr_fv_srch

[files]
rtl/tbr_pkg.sv
rtl/tbr_srch_pkg.sv
rtl/tbr_list_level.sv
rtl/tbr_list.sv
rtl/tbr_srch.sv
dv/formal/tbr_fv_srch_expand.sv
dv/formal/tbr_fv_srch.sv
