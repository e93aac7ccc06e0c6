# Reset timing from the clock tree on
# A unit's reset fans out unbuffered until placement, so the constraints leave it untimed. Placement
# buffers it, and from here on it is timed like any other input that comes from a flop.
if {$::env(DESIGN_NAME) ni {dh_mimo_top dh_small_units dh_est_top dh_est_small_units}} {
  unset_path_exceptions -from [get_ports rst_ni]
}
