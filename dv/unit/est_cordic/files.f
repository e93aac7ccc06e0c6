+incdir+rtl
rtl/dh_pkg.sv
rtl/dh_est_pkg.sv
dv/cmodel/dh_est_dpi_pkg.sv
rtl/dh_est_cordic.sv
dv/unit/est_cordic/tb_est_cordic.sv
