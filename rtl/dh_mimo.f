+incdir+rtl
rtl/dh_pkg.sv
rtl/dh_reg_pkg.sv
rtl/dh_reset_sync.sv
rtl/dh_ram_sp.sv
rtl/dh_ram_1r1w.sv
rtl/dh_regs.sv
rtl/dh_vec_ingress.sv
rtl/dh_out_fifo.sv
rtl/dh_chan_ingress.sv
rtl/dh_chan_preproc.sv
rtl/dh_chan_store.sv
rtl/dh_rotate_preest.sv
rtl/dh_survivor_estimate.sv
rtl/dh_cluster_select.sv
rtl/dh_ped.sv
rtl/dh_child_gen.sv
rtl/dh_sort_subgroup.sv
rtl/dh_merge_node.sv
rtl/dh_kbest_sorter.sv
rtl/dh_tree_layer.sv
rtl/dh_soft_out.sv
rtl/dh_mimo_top.sv
rtl/dh_chan_scale.sv
rtl/dh_chan_update.sv
rtl/dh_divider.sv
rtl/dh_isqrt.sv
rtl/dh_chan_gram.sv
rtl/dh_chan_column_step.sv
