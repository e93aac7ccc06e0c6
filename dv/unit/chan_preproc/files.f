+incdir+rtl
rtl/dh_pkg.sv
dv/cmodel/dh_dpi_pkg.sv
rtl/dh_isqrt.sv
rtl/dh_divider.sv
rtl/dh_chan_scale.sv
rtl/dh_chan_update.sv
rtl/dh_chan_gram.sv
rtl/dh_chan_column_step.sv
rtl/dh_chan_preproc.sv
dv/unit/chan_preproc/tb_chan_preproc.sv
