# Synthesis of the detector at the slow corner
# Words: top file_list sdc out_dir threads liberty...
# The top word may carry parameter values after the module name, as in {dh_tree_layer LAYER=3}
if {[llength $argv] < 6} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS LIB..."
  exit 2
}
lassign $argv top_word file_list sdc out_dir threads
set top [lindex $top_word 0]
set parameters [lrange $top_word 1 end]
set libs [lrange $argv 5 end]

# Read a file list: +define+, +incdir+, -f and sources
proc read_list {path defines_var incdirs_var files_var} {
  upvar $defines_var defines
  upvar $incdirs_var incdirs
  upvar $files_var files
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {[string match {+define+*} $word]} {
        foreach item [split [string range $word 8 end] +] {
          if {$item ne ""} {
            lappend defines $item
          }
        }
      } elseif {[string match {+incdir+*} $word]} {
        foreach item [split [string range $word 8 end] +] {
          if {$item ne ""} {
            lappend incdirs $item
          }
        }
      } elseif {$word eq "-f"} {
        incr i
        read_list [lindex $words $i] defines incdirs files
      } elseif {[string index $word 0] in {- +}} {
        error "unsupported word in $path: $word"
      } else {
        if {![file exists $word]} {
          error "missing source in $path: $word"
        }
        lappend files $word
      }
    }
  }
}

set defines {}
set incdirs {}
set files {}
read_list $file_list defines incdirs files

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
# Same don't-use list as the platform
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
foreach incdir $incdirs {
  lappend rtl_options -include $incdir
}
read_rtl {*}$rtl_options {*}$files

# Keep module borders for the per-unit report; optimisation still crosses them
set_keep_hierarchy -all -across
set_design_rules -same_polarity
set_reset_inputs rst_ni
# The constraints pick the unit's port budgets by this name, as under the OpenROAD flow
set ::env(DESIGN_NAME) $top
read_sdc $sdc
synthesize -stages $out_dir/stages

report_results > $out_dir/results.txt
report_worst_slack -digits 1 > $out_dir/worst_slack.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/violations.txt
report_checks > $out_dir/worst_path.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells_by_module.txt
report_cell_usage -flat > $out_dir/cells_flat.txt
write_netlist $out_dir/netlist.v
