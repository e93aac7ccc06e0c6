rtl/dh_pkg.sv
rtl/dh_reg_pkg.sv
rtl/dh_reset_sync.sv
dv/models/fakeregfile_32x46.sv
rtl/dh_ram_1r1w.sv
rtl/dh_out_fifo.sv
dv/unit/out_fifo/tb_out_fifo.sv
