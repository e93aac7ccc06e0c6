+incdir+rtl
rtl/dh_pkg.sv
rtl/dh_reg_pkg.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_32x46.sv
dv/cmodel/dh_dpi_pkg.sv
dv/tb/dh_tb_ctrl_if.sv
dv/tb/dh_tb_stream_if.sv
dv/tb/dh_tb_llr_if.sv
dv/tb/dh_tb_apb_if.sv
dv/tb/dh_tb_pkg.sv
dv/tb/dh_tb_scoreboard_pkg.sv
dv/tb/dh_tb_env_pkg.sv
dv/tb/dh_tb_register_test_pkg.sv
dv/tb/dh_tb_test_pkg.sv
dv/tb/dh_tb_protocol_checker.sv
dv/tb/tb_dh_mimo_top.sv
