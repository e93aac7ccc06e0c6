rtl/dh_pkg.sv
rtl/dh_merge_node.sv
rtl/dh_sort_subgroup.sv
rtl/dh_kbest_sorter.sv
dv/formal/sorter/dh_sorter_harness.sv
dv/unit/sorter_sva/tb_sorter_sva.sv
