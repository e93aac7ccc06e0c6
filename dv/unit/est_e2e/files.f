+incdir+dv/unit/est_e2e
-f rtl/dh_mimo.f
-f rtl/dh_est_units.f
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_32x46.sv
dv/cmodel/dh_dpi_pkg.sv
dv/cmodel/dh_est_dpi_pkg.sv
dv/unit/est_top/est_top_gen_pkg.sv
dv/unit/est_e2e/est_e2e_gen_pkg.sv
dv/unit/est_e2e/tb_est_e2e.sv
