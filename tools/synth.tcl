# =============================================================================
# synth.tcl
# gatesyn script for a unit or the top at the slow corner
# =============================================================================
#
# words: UNIT SOURCE_LIST SDC OUTDIR [NAME=VALUE..]

lassign $argv unit source_list sdc out_dir
set parameters [lrange $argv 4 end]
set root [file dirname [file dirname [file normalize [info script]]]]

# Threads (SYNTH_THREADS), one unless set. The netlist is the same at any count.
if {[info exists ::env(SYNTH_THREADS)] && $::env(SYNTH_THREADS) ne ""} {
  set_thread_count $::env(SYNTH_THREADS)
}

# Libraries, cells first so that their units hold for the run
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [lsort [glob $out_dir/lib/*.lib]]
# Each macro library is named after its one cell
set macro_libraries [lsort [glob -nocomplain $out_dir/macros/*.lib]]
set macro_cells {}
foreach library $macro_libraries {
  lappend macro_cells [file rootname [file tail $library]]
}
if {[llength $macro_libraries] > 0} {
  read_liberty $macro_libraries
}

# Sources, with paths from the repository root
set sources {}
set includes {}
set handle [open $source_list r]
foreach line [split [read $handle] "\n"] {
  regsub {//.*} $line {} line
  foreach word $line {
    if {[string match +incdir+* $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} { lappend includes [file join $root $folder] }
      }
    } else {
      lappend sources [file join $root $word]
    }
  }
}
close $handle

# The simulation model of a macro is left out, so its cell is instantiated
set kept_sources {}
foreach source $sources {
  set handle [open $source r]
  set text [read $handle]
  close $handle
  set model ""
  foreach cell $macro_cells {
    if {[regexp -line -- "^\\s*module\\s+$cell\\M" $text]} { set model $cell }
  }
  if {$model eq ""} {
    lappend kept_sources $source
  } else {
    puts "synth.tcl: left out [file tail $source], the model of macro $model"
  }
}

set options [list -top $unit]
foreach folder $includes { lappend options -include $folder }
foreach parameter $parameters { lappend options -parameter $parameter }
read_rtl {*}$options {*}$kept_sources

# Settings before the design is linked
set_reset_inputs rst_n

# Modules kept with the names and ports of their text (SYNTH_KEEP_MODULES),
# for a netlist that a testbench probes by hierarchical names
if {[info exists ::env(SYNTH_KEEP_MODULES)] && $::env(SYNTH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP_MODULES)
}
set_design_rules -same_polarity

read_sdc -read_dir [file dirname $sdc] $sdc

# Inputs of the equivalence check, when asked for. The stages do not change
# the netlist, so the timing results stay those of a plain run.
set synthesize_options {}
if {[info exists ::env(SYNTH_EQUIV_DIR)] && $::env(SYNTH_EQUIV_DIR) ne ""} {
  set equiv_dir $::env(SYNTH_EQUIV_DIR)
  file delete -force $equiv_dir/stages
  file mkdir $equiv_dir
  write_reference -findings $equiv_dir/findings.txt $equiv_dir/reference.v
  lappend synthesize_options -stages $equiv_dir/stages
}
synthesize {*}$synthesize_options

report_results > $out_dir/results.txt
report_worst_slack -max -digits 1 > $out_dir/worst_slack.txt
report_checks -path_count 200 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
write_netlist $out_dir/netlist.v

# =============================================================================
# Macro report
# =============================================================================
# One line "macro CELL COUNT" for each macro cell in use, and one line
# "untimed INSTANCE" for an instance with no timed path into it or none out
# of it. The worst paths out of and into the macros go to macro_paths.txt.
set report [open $out_dir/macros.txt w]
puts $report "macro_libraries [llength $macro_libraries]"
set counts [dict create]
set macro_instances {}
foreach cell [get_cells -quiet -hierarchical *] {
  set reference [get_property $cell ref_name]
  if {[lsearch -exact $macro_cells $reference] < 0} { continue }
  dict incr counts $reference
  lappend macro_instances $cell
  set timed_in 0
  set timed_out 0
  foreach pin [get_pins -quiet -of_objects $cell] {
    if {[get_property $pin is_register_clock] || [get_property $pin is_clock]} { continue }
    set slack [get_property $pin slack_max]
    if {$slack eq "" || $slack >= 1e29} { continue }
    if {[get_property $pin direction] eq "input"} {
      set timed_in 1
    } else {
      set timed_out 1
    }
  }
  if {!($timed_in && $timed_out)} {
    puts $report "untimed [get_full_name $cell]"
  }
}
dict for {reference count} $counts {
  puts $report "macro $reference $count"
}
close $report

if {[llength $macro_instances] > 0} {
  report_checks -path_count 5 -through [get_pins -of_objects $macro_instances -filter "direction == output"] \
    > $out_dir/macro_paths.txt
  report_checks -path_count 5 -to $macro_instances >> $out_dir/macro_paths.txt
}
