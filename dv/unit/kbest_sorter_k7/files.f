rtl/dh_pkg.sv
rtl/dh_merge_node.sv
rtl/dh_sort_subgroup.sv
rtl/dh_kbest_sorter.sv
dv/unit/kbest_sorter/tb_kbest_sorter.sv
dv/unit/kbest_sorter_k7/tb_kbest_sorter_k7.sv
