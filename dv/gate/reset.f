+incdir+rtl
rtl/dh_pkg.sv
rtl/dh_reg_pkg.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_32x46.sv
dv/gate/tb_gate_reset.sv
