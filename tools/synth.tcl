# =============================================================================
# synth.tcl
# gatesyn script for one unit at the slow corner
# =============================================================================
#
# words: UNIT SOURCE_LIST SDC OUTDIR [NAME=VALUE..]

lassign $argv unit source_list sdc out_dir
set parameters [lrange $argv 4 end]
set root [file dirname [file dirname [file normalize [info script]]]]

# Libraries
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [lsort [glob $out_dir/lib/*.lib]]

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

set options [list -top $unit]
foreach folder $includes { lappend options -include $folder }
foreach parameter $parameters { lappend options -parameter $parameter }
read_rtl {*}$options {*}$sources

# Settings before the design is linked
set_reset_inputs rst_n
set_design_rules -same_polarity

read_sdc -read_dir [file dirname $sdc] $sdc
synthesize

report_results > $out_dir/results.txt
report_worst_slack -max -digits 1 > $out_dir/worst_slack.txt
report_checks -path_count 5 > $out_dir/paths.txt
write_netlist $out_dir/netlist.v
