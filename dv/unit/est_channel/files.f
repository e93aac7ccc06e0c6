-f rtl/dh_est.f
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_32x46.sv
dv/cmodel/dh_est_dpi_pkg.sv
dv/unit/est_channel/tb_est_channel.sv
