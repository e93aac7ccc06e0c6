+incdir+rtl
rtl/dh_pkg.sv
rtl/dh_reg_pkg.sv
dv/cmodel/dh_dpi_pkg.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_32x46.sv
rtl/dh_ram_sp.sv
rtl/dh_isqrt.sv
rtl/dh_divider.sv
rtl/dh_chan_scale.sv
rtl/dh_chan_update.sv
rtl/dh_chan_gram.sv
rtl/dh_chan_column_step.sv
rtl/dh_chan_preproc.sv
rtl/dh_chan_ingress.sv
rtl/dh_chan_store.sv
dv/unit/chan_store/tb_chan_store.sv
