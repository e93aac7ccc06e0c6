rtl/dh_pkg.sv
dv/cmodel/dh_dpi_pkg.sv
dv/unit/cmodel/tb_cmodel.sv
