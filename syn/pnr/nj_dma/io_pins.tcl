# Clock pins of nj_dma (the flow's POST_MACRO_PLACE_TCL, after the macro placer has placed
# the four blocks; IO_CONSTRAINTS runs in the floorplan step, before it). clk_front_i,
# clk_cdc_i, clk_tcdm_i and clk_realign_i each drive one block's clock pin and soc_clk_i
# the CDC bridge's SoC clock pin: nets with one sink, which the clock tree synthesis leaves
# without buffers, so each port sits on the die edge nearest its pin (the blocks have pins
# on all four sides, where each block's pin placer put them), at the pin's coordinate along
# that edge: left and right edges on M4, top and bottom on M5. clk_i, which clocks this
# layout's own registers, and clk_evt_i (its event registers) are left to the flow's pin
# placer.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set die_x0 [expr {double([$die xMin]) / $dbu}]
set die_y0 [expr {double([$die yMin]) / $dbu}]
set die_x1 [expr {double([$die xMax]) / $dbu}]
set die_y1 [expr {double([$die yMax]) / $dbu}]
foreach port {clk_front_i clk_cdc_i clk_tcdm_i clk_realign_i soc_clk_i} {
  set bterm [$block findBTerm $port]
  if {$bterm eq "NULL" || $bterm eq ""} {
    error "io_pins.tcl: no port $port"
  }
  set sinks [[$bterm getNet] getITerms]
  if {[llength $sinks] != 1} {
    error "io_pins.tcl: $port has [llength $sinks] sinks, not one block clock pin"
  }
  set sink [lindex $sinks 0]
  set box [$sink getBBox]
  set x [expr {([$box xMin] + [$box xMax]) / 2.0 / $dbu}]
  set y [expr {([$box yMin] + [$box yMax]) / 2.0 / $dbu}]
  set edges [list \
    [list [expr {$x - $die_x0}] $die_x0 $y M4 {0.084 0.024}] \
    [list [expr {$die_x1 - $x}] $die_x1 $y M4 {0.084 0.024}] \
    [list [expr {$y - $die_y0}] $x $die_y0 M5 {0.024 0.084}] \
    [list [expr {$die_y1 - $y}] $x $die_y1 M5 {0.024 0.084}]]
  lassign [lindex [lsort -real -index 0 $edges] 0] dist px py layer size
  puts [format "io_pins.tcl: %s at (%.2f, %.2f) on %s, %.1f um from %s/%s" $port $px $py \
          $layer $dist [[$sink getInst] getName] [[$sink getMTerm] getName]]
  place_pin -pin_name $port -layer $layer -location [list $px $py] -pin_size $size \
    -force_to_die_boundary
}
