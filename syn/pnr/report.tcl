# One row of the layout table (make pnr) from a finished partition layout: openroad runs it
# through the flow's `run` target, in the flow's environment for that partition. It reads
# the routed database with its SDC and extracted parasitics, the flow's metrics (JSON), the
# partition's commit and its /usr/bin/time -v record, and prints one line:
#   ROW partition commit cells macros area_um2 util_% WC_setup WC_hold BC_setup BC_hold
#       drc unrouted wall_time peak_GB          (slacks in ps at the two corners)
package require json

proc metrics {stage} {
  set f [glob -nocomplain $::env(LOG_DIR)/$stage.json]
  if {$f eq ""} { return {} }
  set fh [open $f]
  set d [json::json2dict [read $fh]]
  close $fh
  return $d
}

proc field {dict key} {
  if {[dict exists $dict $key]} { return [dict get $dict $key] }
  return "-"
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}
set_propagated_clock [all_clocks]

set slacks {}
foreach corner {WC BC} {
  foreach mm {-max -min} {
    lappend slacks [format %.0f [sta::worst_slack $mm -corner $corner]]
  }
}

# A signal net with more than one pin and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} { incr unrouted }
}

set fin [metrics 6_report]
set drt [metrics 5_2_route]

set commit -
set part_dir $::env(WORK_HOME)
if {[file exists $part_dir/commit.txt]} {
  set fh [open $part_dir/commit.txt]
  set commit [string trim [read $fh]]
  close $fh
}
set wall -
set peak -
if {[file exists $part_dir/time.txt]} {
  set fh [open $part_dir/time.txt]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {Elapsed \(wall clock\) time.*: (\S+)} $line -> t]} { set wall $t }
    if {[regexp {Maximum resident set size \(kbytes\): (\d+)} $line -> kb]} {
      set peak [format %.1f [expr {$kb / 1048576.0}]]
    }
  }
  close $fh
}

puts [join [list ROW [file tail $part_dir] $commit \
  [field $fin finish__design__instance__count__stdcell] \
  [field $fin finish__design__instance__count__macros] \
  [format %.0f [field $fin finish__design__instance__area]] \
  [format %.1f [expr {100.0 * [field $fin finish__design__instance__utilization]}]] \
  {*}$slacks [field $drt detailedroute__route__drc_errors] $unrouted $wall $peak] " "]
