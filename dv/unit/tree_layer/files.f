rtl/dh_pkg.sv
dv/cmodel/dh_dpi_pkg.sv
dv/models/fakeregfile_32x46.sv
rtl/dh_ram_1r1w.sv
rtl/dh_survivor_estimate.sv
rtl/dh_cluster_select.sv
rtl/dh_ped.sv
rtl/dh_child_gen.sv
dv/tb/dh_tb_cover.sv
rtl/dh_merge_node.sv
rtl/dh_sort_subgroup.sv
rtl/dh_kbest_sorter.sv
rtl/dh_tree_layer.sv
dv/unit/tree_layer/tb_tree_layer.sv
