[tasks]
sorted_small small sorted
a_small small a
b_small small b
leaf_small small leaf
sorted_large large sorted
a_large large a
b_large large b
leaf_large large leaf

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_list tbr_pkg.sv tbr_srch_pkg.sv tbr_list_level.sv tbr_list.sv tbr_fv_list_check.sv tbr_fv_list.sv
large: read_slang -D FORMAL --top tbr_fv_list tbr_pkg.sv tbr_srch_pkg.sv tbr_list_level.sv tbr_list.sv tbr_fv_list_check.sv tbr_fv_list.sv
prep -top tbr_fv_list
flatten
sorted: chformal -remove c:*_kept
a: chformal -remove c:*_b_kept c:*_leaf_kept
b: chformal -remove c:*_a_kept c:*_leaf_kept
leaf: chformal -remove c:*_a_kept c:*_b_kept
a: chformal -assert2assume c:*a_list_sorted
b: chformal -assert2assume c:*a_list_sorted
leaf: chformal -assert2assume c:*a_list_sorted

[files]
rtl/tbr_pkg.sv
rtl/tbr_srch_pkg.sv
rtl/tbr_list_level.sv
rtl/tbr_list.sv
dv/formal/tbr_fv_list_check.sv
dv/formal/tbr_fv_list.sv
