rtl/dh_isqrt.sv
dv/unit/isqrt/tb_isqrt.sv
