rtl/dh_pkg.sv
rtl/dh_reg_pkg.sv
rtl/dh_reset_sync.sv
rtl/dh_regs.sv
dv/unit/regs/tb_regs.sv
