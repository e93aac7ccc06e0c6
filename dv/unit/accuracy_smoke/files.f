rtl/dh_pkg.sv
dv/cmodel/dh_dpi_pkg.sv
dv/unit/accuracy_smoke/tb_accuracy_smoke.sv
