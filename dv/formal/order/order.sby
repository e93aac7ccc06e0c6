# Output order, no loss or duplication, the ready rule and bounded progress, with a 4-entry output
# buffer and a 20-cycle datapath (k-induction over the strengthened harness, so the proof is unbounded)
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D DH_OUT_DEPTH=4 -I . --top dh_order_harness dh_pkg.sv dh_ram_1r1w.sv dh_vec_ingress.sv dh_out_fifo.sv dh_order_harness.sv
prep -top dh_order_harness
# Map the LLR buffer to flops so that bits no property reads are removed
memory_map
opt -full

[files]
../../../rtl/dh_assert.svh
../../../rtl/dh_pkg.sv
../../../rtl/dh_ram_1r1w.sv
../../../rtl/dh_vec_ingress.sv
../../../rtl/dh_out_fifo.sv
dh_order_harness.sv
