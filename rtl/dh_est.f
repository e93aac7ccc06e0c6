+incdir+rtl
rtl/dh_pkg.sv
rtl/dh_reset_sync.sv
rtl/dh_ram_sp.sv
rtl/dh_ram_1r1w.sv
rtl/dh_divider.sv
-f rtl/dh_est_units.f
