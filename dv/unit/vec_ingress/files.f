rtl/dh_pkg.sv
rtl/dh_reg_pkg.sv
rtl/dh_reset_sync.sv
rtl/dh_regs.sv
rtl/dh_vec_ingress.sv
dv/unit/vec_ingress/tb_vec_ingress.sv
