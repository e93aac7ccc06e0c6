rtl/dh_pkg.sv
dv/cmodel/dh_dpi_pkg.sv
rtl/dh_survivor_estimate.sv
rtl/dh_cluster_select.sv
rtl/dh_ped.sv
rtl/dh_child_gen.sv
dv/tb/dh_tb_cover.sv
dv/unit/child_gen/tb_child_gen_pkg.sv
dv/unit/child_gen/tb_child_gen.sv
