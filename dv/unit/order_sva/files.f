rtl/dh_pkg.sv
rtl/dh_reset_sync.sv
rtl/dh_ram_1r1w.sv
rtl/dh_vec_ingress.sv
rtl/dh_out_fifo.sv
dv/formal/order/dh_order_harness.sv
dv/unit/order_sva/tb_order_sva.sv
