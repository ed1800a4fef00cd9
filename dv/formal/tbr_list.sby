[tasks]
sorted_small small_reset sorted
a_small small_pass a pass
b_small small_pass b pass
leaf_small small_pass leaf pass
sorted_large large_reset sorted
a_large large_reset a kind
b_large large_reset b kind
stages_large large_reset stages
leaf_large large_pass leaf pass

[options]
~pass: mode prove
pass: mode bmc
sorted: depth 5
kind: depth 5
stages: depth 2
pass: depth 6

[engines]
smtbmc bitwuzla

[script]
small_reset: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_list tbr_pkg.sv tbr_srch_pkg.sv tbr_list_level.sv tbr_list.sv tbr_fv_list_check.sv tbr_fv_list.sv
small_pass: read_slang -D FORMAL -D TBR_FV_ONE_PASS -D TBR_BUILD_SMALL --top tbr_fv_list tbr_pkg.sv tbr_srch_pkg.sv tbr_list_level.sv tbr_list.sv tbr_fv_list_check.sv tbr_fv_list.sv
large_reset: read_slang -D FORMAL --top tbr_fv_list tbr_pkg.sv tbr_srch_pkg.sv tbr_list_level.sv tbr_list.sv tbr_fv_list_check.sv tbr_fv_list.sv
large_pass: read_slang -D FORMAL -D TBR_FV_ONE_PASS --top tbr_fv_list tbr_pkg.sv tbr_srch_pkg.sv tbr_list_level.sv tbr_list.sv tbr_fv_list_check.sv tbr_fv_list.sv
prep -top tbr_fv_list
flatten
sorted: chformal -remove c:*_kept
a: chformal -remove c:*_b_kept c:*_leaf_kept c:*_insert_kept c:*_level2_kept c:*_level3_kept
b: chformal -remove c:*_a_kept c:*_leaf_kept c:*_insert_kept c:*_level2_kept c:*_level3_kept
leaf: chformal -remove c:*_a_kept c:*_b_kept c:*_insert_kept c:*_level2_kept c:*_level3_kept
stages: chformal -remove c:*_a_kept c:*_b_kept c:*_leaf_kept
pass: chformal -remove c:*a_list_sorted
kind: chformal -assert2assume c:*a_list_sorted
stages: chformal -assert2assume c:*a_list_sorted

[files]
rtl/tbr_pkg.sv
rtl/tbr_srch_pkg.sv
rtl/tbr_list_level.sv
rtl/tbr_list.sv
dv/formal/tbr_fv_list_check.sv
dv/formal/tbr_fv_list.sv
