# The sorter's parts keep exactly the smallest keys, at K_MAX = 4: a merge node, the root tree's
# first two merge sizes and a subgroup
[tasks]
node_k4 node k4
node_root_1_2 node root_1_2
node_root_2_4 node root_2_4
subgroup_k4 subgroup k4

[options]
node: mode bmc
node: depth 3
subgroup: mode bmc
subgroup: depth 8

[engines]
smtbmc bitwuzla

[script]
k4: read_slang -DDH_K_MAX=4 -DSYNTHESIS -I. dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv tb_merge_formal.sv tb_subgroup_formal.sv
root_1_2: read_slang -DDH_K_MAX=12 -DSYNTHESIS -I. dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv tb_merge_formal.sv tb_subgroup_formal.sv -G IN_LEN=1 -G OUT_LEN=2 --top tb_merge_formal
root_2_4: read_slang -DDH_K_MAX=12 -DSYNTHESIS -I. dh_pkg.sv dh_merge_node.sv dh_sort_subgroup.sv tb_merge_formal.sv tb_subgroup_formal.sv -G IN_LEN=2 -G OUT_LEN=4 --top tb_merge_formal
node: prep -top tb_merge_formal
subgroup: prep -top tb_subgroup_formal

[files]
../../../rtl/dh_pkg.sv
../../../rtl/dh_assert.svh
../../../rtl/dh_merge_node.sv
../../../rtl/dh_sort_subgroup.sv
tb_merge_formal.sv
tb_subgroup_formal.sv
