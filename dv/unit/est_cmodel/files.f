rtl/dh_pkg.sv
rtl/dh_est_pkg.sv
dv/cmodel/dh_est_dpi_pkg.sv
dv/unit/est_cmodel/tb_est_cmodel.sv
