# Layout hook (POST_SYNTH_TCL, OpenROAD, on the synthesized netlist before the flow writes
# 1_synth.odb): set_dont_touch on the nets between the stages of every synchronizer chain,
# kept as a module of its own by synthesis (syn/part/sync_keep.tcl) and flattened here into
# instances named <chain>/sync_q[<stage>]...: a net driven by a chain cell (its flops and
# the inverters between and after them; not its tie cell, which the flow's tie repair may
# copy) whose loads are all cells of that chain, so that no buffering, cloning or hold
# repair splits the chain or moves logic into it. The cells themselves are not marked:
# OpenROAD does not connect the clock tree to a dont_touch instance (ODB-0370) nor buffer a
# reset net that reaches one (RSZ-3006); the flow only resizes them, and synthesis keeps
# them (keep). The chain's input and output nets stay free (the input is bounded by the
# crossing's maximum delay, the output drives the domain's logic); the SDCs bound each
# stage-to-stage path (integration guide, synchronizers).
set nj_sync_block [ord::get_db_block]
set nj_sync_chains [dict create]
foreach inst [$nj_sync_block getInsts] {
  if {[regexp {^(.*)/sync_q\\?\[[0-9]+\\?\]} [$inst getName] -> chain]} {
    dict set nj_sync_chains $chain 1
  }
}
set nj_sync_cells {}
foreach inst [$nj_sync_block getInsts] {
  set name [$inst getName]
  set slash [string last / $name]
  set chain [string range $name 0 [expr {$slash - 1}]]
  if {$slash > 0 && [dict exists $nj_sync_chains $chain]
      && ![string match TIE* [[$inst getMaster] getName]]} {
    lappend nj_sync_cells $inst
  }
}
set nj_sync_nets 0
foreach inst $nj_sync_cells {
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || ![$iterm isOutputSignal] || [llength [$net getBTerms]]} {
      continue
    }
    set inside 1
    foreach sink [$net getITerms] {
      if {[lsearch -exact $nj_sync_cells [$sink getInst]] < 0} {
        set inside 0
      }
    }
    if {$inside} {
      $net setDoNotTouch 1
      incr nj_sync_nets
    }
  }
}
puts "SYNC DONT_TOUCH [dict size $nj_sync_chains] chains, [llength $nj_sync_cells] cells,\
  $nj_sync_nets nets"
