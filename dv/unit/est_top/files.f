+incdir+dv/unit/est_top
-f rtl/dh_est.f
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_32x46.sv
dv/cmodel/dh_est_dpi_pkg.sv
dv/unit/est_top/est_top_gen_pkg.sv
dv/unit/est_top/tb_est_top.sv
