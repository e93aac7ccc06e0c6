# Pins of the estimator's symbol slots and the flops that drive them, beside the band of syn/macro_band.tcl
# The channel lanes' read data leave on the left edge and all other ports on the right, in the middle
# of the band, so that no macro stands between a pin and its cells. Each read data output must settle
# by 15% of the period, and its flop takes its input from a read mux that spans the band, so placement
# leaves such flops midway. A region at each end of the band holds every flop that drives a read data
# pin (with the inverter between them) next to its pins; the mux's long wire gets the whole cycle.

proc dh_est_slots_ports {} {
  set pin_span 70.0
  set flop_depth 10.0

  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set middle [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
  set low [expr {$middle - $pin_span / 2.0}]
  set high [expr {$middle + $pin_span / 2.0}]

  # Pins
  set pins(left) {}
  set pins(right) {}
  foreach port [$block getBTerms] {
    if {[[$port getNet] getSigType] ni {SIGNAL CLOCK RESET}} {
      continue
    }
    set side [expr {[string match {ch_rd_data_o*} [$port getName]] ? "left" : "right"}]
    lappend pins($side) [$port getName]
  }
  set span [format "%.3f-%.3f" $low $high]
  set_io_pin_constraint -pin_names $pins(left) -region left:$span
  set_io_pin_constraint -pin_names $pins(right) -region right:$span

  # Output flop regions
  set edges(left) [list [$core xMin] [expr {[$core xMin] + round($flop_depth * $dbu)}]]
  set edges(right) [list [expr {[$core xMax] - round($flop_depth * $dbu)}] [$core xMax]]
  foreach side {left right} {
    set region [odb::dbRegion_create $block "read_data_$side"]
    lassign $edges($side) x_low x_high
    odb::dbBox_create $region $x_low [expr {round($low * $dbu)}] $x_high [expr {round($high * $dbu)}]
    set members 0
    foreach name $pins($side) {
      if {![string match {*_rd_data_o*} $name]} {
        continue
      }
      # Back from the pin through inverters and buffers to the flop
      set net [[$block findBTerm $name] getNet]
      while {1} {
        set driver [$net getFirstOutput]
        if {$driver eq "NULL"} {
          error "dh_est_slots_ports: no cell drives $name"
        }
        set inst [$driver getInst]
        $region addInst $inst
        incr members
        if {[[$inst getMaster] isSequential]} {
          break
        }
        set inputs {}
        foreach term [$inst getITerms] {
          if {[$term isInputSignal]} {
            lappend inputs $term
          }
        }
        if {[llength $inputs] != 1} {
          error "dh_est_slots_ports: $name is driven by [$inst getName], not a flop"
        }
        set net [[lindex $inputs 0] getNet]
      }
    }
    puts "dh_est_slots_ports: $members cells of the read data in the $side region"
  }
}

dh_est_slots_ports
