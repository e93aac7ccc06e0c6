+incdir+rtl
rtl/dh_pkg.sv
dv/cmodel/dh_dpi_pkg.sv
dv/models/fakeregfile_32x46.sv
rtl/dh_ram_1r1w.sv
rtl/dh_soft_out.sv
dv/tb/dh_tb_cover.sv
dv/unit/soft_out/tb_soft_out.sv
