# Synthesis hook (SYNTH_CANONICALIZE_TCL, yosys): every synchronizer chain (each instance of
# nj_tech_sync, which slang elaborates as a module of its own) is kept as a module of the
# netlist (keep_hierarchy) with its flops and wires marked keep, so that no pass flattens,
# merges, retimes or removes a stage and no logic is moved between the stages. The layout
# hook syn/part/sync_dont_touch.tcl marks the nets between the same cells dont_touch; the
# SDCs bound each stage-to-stage path (integration guide, synchronizers).
set nj_sync_mods {}
foreach mod [tee -q -s result.string select -list-mod nj_tech_sync*] {
  if {![string match {nj_tech_sync*} $mod]} {
    continue
  }
  lappend nj_sync_mods $mod
  setattr -mod -set keep_hierarchy 1 $mod
  setattr -set keep 1 "$mod/c:* $mod/w:sync_q"
}
puts "SYNC KEEP [llength $nj_sync_mods] nj_tech_sync modules"
