rtl/dh_pkg.sv
rtl/dh_reg_pkg.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_32x46.sv
rtl/dh_ram_sp.sv
rtl/dh_ram_1r1w.sv
dv/unit/ram/tb_ram_sp_case.sv
dv/unit/ram/tb_ram_1r1w_case.sv
dv/unit/ram/tb_ram.sv
