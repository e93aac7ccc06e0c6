`verilator_config
// The shared packages hold every build's constants and the testbench's, so one build leaves some unread
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/dh_reg_pkg.sv"
// Assertions sample rst_ni through disable iff, which Verilator counts as a synchronous use of an asynchronous reset
lint_off -rule SYNCASYNCNET
// The shared package holds the carry-save helper class beside its types
lint_off -rule DECLFILENAME -file "*rtl/dh_pkg.sv" -match "*CLASS name*"
