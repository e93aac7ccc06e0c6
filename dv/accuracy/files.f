-f rtl/dh_mimo.f
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_32x46.sv
dv/cmodel/dh_dpi_pkg.sv
dv/accuracy/tb_accuracy.sv
