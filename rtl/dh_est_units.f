rtl/dh_est_pkg.sv
rtl/dh_est_reg_pkg.sv
rtl/dh_est_channel_pkg.sv
rtl/dh_est_cordic.sv
rtl/dh_est_regs.sv
rtl/dh_est_ingress_noise.sv
rtl/dh_est_ingress.sv
rtl/dh_est_slots.sv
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
rtl/dh_est_phase_pilots.sv
rtl/dh_est_phase.sv
rtl/dh_est_rotate_out.sv
rtl/dh_est_rotate.sv
rtl/dh_est_top.sv
