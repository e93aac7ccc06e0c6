# The whole partial sorter keeps exactly the K smallest keys in key order, at K_MAX = 4 with 3-bit
# metrics. The root is proved by k-induction. The folded sorter is proved in two parts. The lists of each
# pair of subgroups (g and g + 8) after every vector are checked by BMC from reset to depth 7, which covers
# a vector of two pairs, one with a gap, and the next vector starting while the lists are loaded. With the
# subgroup lists cut from their logic and assumed, the merge tree and the output are proved by k-induction.
[tasks]
root
folded_lists_0 lists
folded_lists_1 lists
folded_lists_2 lists
folded_lists_3 lists
folded_lists_4 lists
folded_lists_5 lists
folded_lists_6 lists
folded_lists_7 lists
folded_tree

[options]
root: mode prove
root: depth 6
lists: mode bmc
lists: depth 7
folded_tree: mode prove
folded_tree: depth 3

[engines]
smtbmc bitwuzla

[script]
root: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=1 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
folded_lists_0: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=0 -G FIRST_STAGE=0 -G LAST_STAGE=0 -G LIST_PAIR=0 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
folded_lists_1: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=0 -G FIRST_STAGE=0 -G LAST_STAGE=0 -G LIST_PAIR=1 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
folded_lists_2: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=0 -G FIRST_STAGE=0 -G LAST_STAGE=0 -G LIST_PAIR=2 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
folded_lists_3: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=0 -G FIRST_STAGE=0 -G LAST_STAGE=0 -G LIST_PAIR=3 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
folded_lists_4: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=0 -G FIRST_STAGE=0 -G LAST_STAGE=0 -G LIST_PAIR=4 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
folded_lists_5: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=0 -G FIRST_STAGE=0 -G LAST_STAGE=0 -G LIST_PAIR=5 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
folded_lists_6: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=0 -G FIRST_STAGE=0 -G LAST_STAGE=0 -G LIST_PAIR=6 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
folded_lists_7: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=0 -G FIRST_STAGE=0 -G LAST_STAGE=0 -G LIST_PAIR=7 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
folded_tree: read_slang -DFORMAL -DSYNTHESIS -DDH_K_MAX=4 -DDH_MET_W=3 -I. --top dh_sorter_harness -G ROOT=0 -G FIRST_STAGE=1 -G LAST_STAGE=5 dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv dh_kbest_sorter.sv dh_sorter_harness.sv
prep -flatten -top dh_sorter_harness
# The subgroup lists, checked by the lists tasks, become free values under the assumption
folded_tree: cutpoint w:u_sorter.g_folded.group_list
folded_tree: opt_clean

[files]
../../../rtl/dh_pkg.sv
../../../rtl/dh_assert.svh
../../../rtl/dh_merge_node.sv
../../../rtl/dh_sort_subgroup.sv
../../../rtl/dh_kbest_sorter.sv
dh_sorter_harness.sv
