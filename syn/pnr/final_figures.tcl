proc corner_slacks {corner delay} {
  set slacks {}
  foreach path [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack \
                  -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    lappend slacks [get_property $path slack]
  }
  return $slacks
}

proc worst_and_total {slacks} {
  if {[llength $slacks] == 0} {
    return {none 0.000}
  }
  set worst [lindex $slacks 0]
  set total 0.0
  foreach slack $slacks {
    if {$slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
  }
  return [list [format %.3f $worst] [format %.3f $total]]
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}

# POWER GRID
# Every placed instance and every shape of each supply must reach the grid. The error file lists one
# "violation type" entry for each unconnected instance or shape.
proc grid_faults {net} {
  set path $::env(REPORTS_DIR)/6_power_grid_[string tolower $net].rpt
  file delete -force $path
  # The check stops with an error where an instance is cut off, so its result is caught.
  if {[catch {check_power_grid -net $net -error_file $path} connected]} {
    set connected 0
  }
  set faults 0
  if {[file exists $path]} {
    set file [open $path r]
    foreach line [split [read $file] "\n"] {
      if {[string match "violation type:*" [string trim $line]]} {
        incr faults
      }
    }
    close $file
  }
  if {!$connected && $faults == 0} {
    set faults 1
  }
  return $faults
}

# FIGURES
# One "name value" line each, as syn/pnr_report.py reads them
set figures [open $::env(REPORTS_DIR)/6_figures.rpt w]
puts $figures "signal_nets $signal_nets"
puts $figures "unrouted_nets $unrouted"
puts $figures "power_grid_vdd_faults [grid_faults VDD]"
puts $figures "power_grid_vss_faults [grid_faults VSS]"

# TIMING
lassign [worst_and_total [corner_slacks slow max]] worst total
puts $figures "setup_wns_slow $worst"
puts $figures "setup_tns_slow $total"
lassign [worst_and_total [corner_slacks fast min]] worst total
puts $figures "hold_wns_fast $worst"
puts $figures "hold_tns_fast $total"
lassign [worst_and_total [corner_slacks fast max]] worst total
puts $figures "setup_wns_fast $worst"
lassign [worst_and_total [corner_slacks slow min]] worst total
puts $figures "hold_wns_slow $worst"
close $figures
