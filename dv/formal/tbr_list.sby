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
# The builds' own list sizes and record widths, because the merges are what is proved.
# Each task keeps only the lists that its merge reads, and assumes the order of those
# alone, so the others drop out of the model.
~pass: mode prove
pass: mode bmc
sorted: depth 5
kind: depth 5
stages: depth 2
pass: depth 6

[engines]
sorted_large: smtbmc boolector
~sorted_large: smtbmc bitwuzla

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
a: chformal -remove c:*a_list_b_sorted c:*a_list_leaf_sorted c:*m_start_b_sorted c:*m_start_leaf_sorted
b: chformal -remove c:*a_list_a_sorted c:*a_list_leaf_sorted c:*m_start_a_sorted c:*m_start_leaf_sorted
leaf: chformal -remove c:*a_list_a_sorted c:*a_list_b_sorted c:*m_start_a_sorted c:*m_start_b_sorted
stages: chformal -remove c:*a_list_a_sorted c:*a_list_b_sorted
pass: chformal -remove c:*a_list_*_sorted
kind: chformal -assert2assume c:*a_list_*_sorted
stages: chformal -assert2assume c:*a_list_*_sorted

[files]
rtl/tbr_pkg.sv
rtl/tbr_srch_pkg.sv
rtl/tbr_list_level.sv
rtl/tbr_list.sv
dv/formal/tbr_fv_list_check.sv
dv/formal/tbr_fv_list.sv
