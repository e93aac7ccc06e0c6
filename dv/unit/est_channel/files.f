+incdir+rtl
rtl/dh_pkg.sv
rtl/dh_est_pkg.sv
rtl/dh_est_channel_pkg.sv
rtl/dh_divider.sv
rtl/dh_est_channel_tmap.sv
rtl/dh_est_channel_scan.sv
rtl/dh_est_channel_fifo.sv
rtl/dh_est_channel_noise.sv
rtl/dh_est_channel_digit.sv
rtl/dh_est_channel_recip.sv
rtl/dh_est_channel_smooth.sv
rtl/dh_est_channel_scale.sv
rtl/dh_est_channel_pilots.sv
rtl/dh_est_channel.sv
dv/cmodel/dh_est_dpi_pkg.sv
dv/unit/est_channel/tb_est_channel.sv
