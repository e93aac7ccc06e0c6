+incdir+rtl
rtl/dh_pkg.sv
dv/cmodel/dh_dpi_pkg.sv
rtl/dh_rotate_preest.sv
dv/unit/rotate_preest/tb_rotate_preest.sv
