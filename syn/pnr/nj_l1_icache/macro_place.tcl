# Macro placement of nj_l1_icache (the flow's MACRO_PLACEMENT_TCL, sourced before its macro
# placer): fakeram7_64x256 has all its ~780 signal pins on its left edge. The macro placer
# put both ways' arrays against the die's left edge with those pins facing it, and global
# routing overflowed in the 2 um channel between them (first run). Here the arrays sit at
# the left edge mirrored (MY, R180), so their pins face the cache's logic in the middle.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set rams {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeram7_64x256"} {
    lappend rams $inst
  }
}
set rams [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $rams]
set x [expr {double([$core xMin]) / $dbu + $halo_x}]
set y_lo [expr {double([$core yMin]) / $dbu + $halo_y}]
set h [expr {double([[[lindex $rams 0] getMaster] getHeight]) / $dbu}]
set y_hi [expr {double([$core yMax]) / $dbu - $halo_y - $h}]
place_macro -macro_name [[lindex $rams 0] getName] -location [list $x $y_hi] -orientation MY
place_macro -macro_name [[lindex $rams 1] getName] -location [list $x $y_lo] -orientation R180
