# gatesyn script for one top at the slow corner; synth.mk sets the SYNTH_* variables.

proc setting {name} {
  global env
  if {![info exists env($name)] || [string trim $env($name)] eq ""} {
    error "synth.tcl: $name is not set"
  }
  return [string trim $env($name)]
}

# File lists hold one word a line: +incdir+DIR, a source, or a comment.
proc expand_env {text} {
  global env
  while {[regexp {\$\{?([A-Za-z_][A-Za-z0-9_]*)\}?} $text match name]} {
    if {![info exists env($name)]} {
      error "synth.tcl: file list names \$$name, which is not set"
    }
    set text [string map [list $match $env($name)] $text]
  }
  return $text
}

proc read_file_list {path} {
  set includes {}
  set sources {}
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    set line [expand_env $line]
    if {[string match {+incdir+*} $line]} {
      foreach dir [split [string range $line 8 end] +] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } elseif {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      error "synth.tcl: $path: option not understood: $line"
    } else {
      lappend sources $line
    }
  }
  return [list $includes $sources]
}

# SETTINGS
set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILE_LIST]
set sdc_file [setting SYNTH_SDC]
set out_dir [setting SYNTH_OUT]
set path_count [setting SYNTH_PATH_COUNT]
file mkdir $out_dir

# LIBRARIES
# The standard cells come first because the first library sets the time unit.
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
set_dont_use [setting SYNTH_DONT_USE]
foreach lef [setting SYNTH_LEFS] {
  read_lef $lef
}
set_thread_count [setting SYNTH_THREADS]

# SOURCES
lassign [read_file_list $file_list] includes sources
set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -include $dir
}
# A unit named in SYNTH_BLACKBOXES stays an instance without a body. A box with parameters is named by their
# values, as the reference of the equivalence check names it.
if {[info exists env(SYNTH_BLACKBOXES)] && [string trim $env(SYNTH_BLACKBOXES)] ne ""} {
  foreach box [string trim $env(SYNTH_BLACKBOXES)] {
    lappend read_args -blackbox $box
  }
  lappend read_args -boxes_by_parameters
}
# Parameters of the top, NAME=VALUE words; the tool refuses a name that the top lacks. parameters.txt records
# them, one a line and empty for the default configuration.
set parameters {}
if {[info exists env(SYNTH_PARAMS)]} {
  set parameters [lsort [string trim $env(SYNTH_PARAMS)]]
}
foreach parameter $parameters {
  lappend read_args -parameter $parameter
}
set record [open $out_dir/parameters.txt w]
foreach parameter $parameters {
  puts $record $parameter
}
close $record
read_rtl {*}$read_args {*}$sources
set_memory_limit [setting SYNTH_MEMORY_MAX_BITS]
set_reset_inputs rst_ni
set_design_rules -same_polarity

# CONSTRAINTS
read_sdc $sdc_file

# BUILD
# With SYNTH_STAGES set, the inner stages that guide the equivalence check go to stages/.
# removed.rpt gives the class of every register bit of the source (kept, or why it went), and registers.rpt
# the fate of each bit (kept, merged into its twin, removed), so the fault checks can be traced in both.
set build_args [list -removed $out_dir/removed.rpt]
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  lappend build_args -stages $out_dir/stages
}
synthesize {*}$build_args
write_netlist $out_dir/$top.v
write_register_record $out_dir/registers.rpt

# REPORTS
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count $path_count -format end > $out_dir/endpoints.rpt
report_checks -path_count $path_count > $out_dir/paths.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt

# PER UNIT
# The design is flat, so only registers and macros keep the name of their instance. Each first-level instance
# gets its register count and the plain timing of its worst register or macro input, before layout adds
# buffers.
proc unit_of {name} {
  if {![regexp {^([^./]+)[./]} $name match unit]} {
    return (top)
  }
  return $unit
}

proc worst_pin {table unit pin} {
  upvar $table worst
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    return
  }
  if {![info exists worst($unit)] || $slack < [lindex $worst($unit) 0]} {
    set worst($unit) [list $slack $pin]
  }
}

set registers {}
foreach cell [all_registers -cells] {
  dict incr registers [unit_of [get_full_name $cell]]
}
foreach pin [all_registers -data_pins] {
  worst_pin worst [unit_of [file dirname [get_full_name $pin]]] $pin
}
foreach cell [get_cells -hierarchical -filter "is_macro == true" *] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    worst_pin worst [unit_of [get_full_name $cell]] $pin
  }
}
foreach port [all_outputs] {
  worst_pin worst (outputs) $port
}

set report [open $out_dir/units.rpt w]
close [open $out_dir/unit_paths.rpt w]
puts $report [format "%-16s %10s %10s  %s" instance registers slack endpoint]
foreach unit [lsort [concat [dict keys $registers] (outputs)]] {
  set count [expr {[dict exists $registers $unit] ? [dict get $registers $unit] : "-"}]
  lassign {none -} slack endpoint
  if {[info exists worst($unit)]} {
    lassign $worst($unit) slack pin
    set slack [format %.3f $slack]
    set endpoint [get_full_name $pin]
    set paths [open $out_dir/unit_paths.rpt a]
    puts $paths "== $unit"
    close $paths
    report_checks -to $pin -path_count 1 >> $out_dir/unit_paths.rpt
  }
  puts $report [format "%-16s %10s %10s  %s" $unit $count $slack $endpoint]
}
close $report
