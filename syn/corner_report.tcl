# Setup and hold at each corner, and the routed state of every net, for the layout check
set report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report w]
close $channel

proc append_line {report text} {
  set channel [open $report a]
  puts $channel $text
  close $channel
}

foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    append_line $report "== $corner $side worst"
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 1 >> $report
    append_line $report "== $corner $side violations"
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max -0.0001 >> $report
  }
}

# Period of every clock
append_line $report "== clocks"
foreach clock [all_clocks] {
  append_line $report "clock [get_full_name $clock] [get_property $clock period]"
}

# Edges and limits of each port's delays, from the constraints as the timer holds them. We read them back
# through write_sdc, because check_setup -no_input_delay in OpenROAD passes a port that has a max delay
# and no min delay. The copy is evaluated in a safe interpreter that only notes set_input_delay and
# set_output_delay, and a delay with no clock counts as none.
proc port_delays {} {
  set path [file join $::env(REPORTS_DIR) 6_corners.sdc]
  write_sdc $path
  set channel [open $path]
  set text [read $channel]
  close $channel

  set reader [interp create -safe]
  $reader eval {
    set delays {}
    proc unknown {args} {}
    proc get_ports {args} {return [lindex $args end]}
    proc get_pins {args} {return [lindex $args end]}
    proc get_clocks {args} {return [lindex $args end]}
    proc note_delay {direction words} {
      global delays
      set edges {rise fall}
      set limits {min max}
      set clocked 0
      for {set index 0} {$index < [llength $words] - 1} {incr index} {
        set word [lindex $words $index]
        switch -- $word {
          -rise - -fall {set edges [string range $word 1 end]}
          -min - -max {set limits [string range $word 1 end]}
          -clock {incr index; set clocked 1}
          -reference_pin {incr index}
          -clock_fall - -add_delay - -level_sensitive - -network_latency_included - -source_latency_included {}
          default {
            if {![string is double -strict $word]} {
              error "set_${direction}_delay with '$word'"
            }
          }
        }
      }
      if {$clocked} {
        foreach port [lindex $words end] {
          lappend delays [list $direction $port $edges $limits]
        }
      }
    }
    proc set_input_delay {args} {note_delay input $args}
    proc set_output_delay {args} {note_delay output $args}
  }
  set status [catch {$reader eval $text} message]
  set delays [$reader eval {set delays}]
  interp delete $reader
  if {$status} {
    error $message
  }

  set given [dict create]
  foreach delay $delays {
    lassign $delay direction pattern edges limits
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] == 0} {
      error "no port $pattern"
    }
    foreach port $ports {
      foreach edge $edges {
        foreach limit $limits {
          dict set given [list $direction [get_full_name $port] $edge $limit] 1
        }
      }
    }
  }

  set lines {}
  foreach direction {input output} {
    if {$direction eq "input"} {
      set ports [all_inputs -no_clocks]
    } else {
      set ports [all_outputs]
    }
    set count 0
    foreach port $ports {
      set name [get_full_name $port]
      set missing {}
      foreach limit {max min} {
        foreach edge {rise fall} {
          if {![dict exists $given [list $direction $name $edge $limit]]} {
            lappend missing $limit
            break
          }
        }
      }
      if {[llength $missing] > 0} {
        lappend lines "$direction $name lacks [join $missing { }]"
        incr count
      }
    }
    lappend lines "${direction}s lacking a delay $count"
  }
  return $lines
}

append_line $report "== port delays"
if {[catch {port_delays} lines]} {
  set lines [list "error $lines"]
}
foreach line $lines {
  append_line $report $line
}

# Endpoints that no clock times, as check_setup lists them
proc unconstrained_endpoints {} {
  set path [file join $::env(REPORTS_DIR) 6_corners_unconstrained.txt]
  check_setup -verbose -unconstrained_endpoints > $path
  set channel [open $path]
  set text [read $channel]
  close $channel

  set count 0
  set lines {}
  foreach line [split $text "\n"] {
    if {[regexp {^Warning: There (?:is|are) ([0-9]+) unconstrained endpoints?\.$} $line -> count]} {
      continue
    } elseif {[regexp {^  (\S+)$} $line -> pin]} {
      lappend lines "endpoint $pin"
    } elseif {[string trim $line] ne ""} {
      error "check_setup said: $line"
    }
  }
  if {$count != [llength $lines]} {
    error "check_setup counted $count unconstrained endpoints and listed [llength $lines]"
  }
  lappend lines "unconstrained endpoints $count"
  return $lines
}

append_line $report "== unconstrained endpoints"
if {[catch {unconstrained_endpoints} lines]} {
  set lines [list "error $lines"]
}
foreach line $lines {
  append_line $report $line
}

# Signal nets with two or more pins and no wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
append_line $report "== nets"
append_line $report "routed $routed"
append_line $report "unrouted $unrouted"
# Opens and dead ends by metal alone, from the router's own check in the hook that the layout script names;
# without it the line is missing and the layout check fails
if {[info exists ::env(DH_WIRING_CHECK)]} {
  source $::env(DH_WIRING_CHECK)
}
append_line $report "== end"
