# OpenSTA timing of one synthesized partition before placement (ideal clocks, no wires).
# Environment: NJ_TOP (module), NJ_NETLIST (yosys netlist), NJ_SDC (constraints), NJ_CORNER
# (WC, the default: slow corner, setup; BC: fast corner, hold), NJ_INS (below). Reports, per
# clock (cluster clk, and soc_clk where the partition has it), every endpoint's worst slack
# and the ten worst paths. Only data pins are timed: the reset trees are unbuffered before
# placement, so the asynchronous (recovery and removal) group is left to the placed design.
# NJ_BLOCK_LIBS (optional): the timing models of the block macros a parent layout places
# (its config.mk's views at this corner), so paths to and from the blocks are timed.
set platform $::env(FLOW_HOME)/platforms/asap7
set corner WC
if {[info exists ::env(NJ_CORNER)]} {
  set corner $::env(NJ_CORNER)
}
set lib_corner [dict get {WC SS BC FF} $corner]
set delay [dict get {WC max BC min} $corner]
foreach lib [glob $platform/lib/NLDM/*RVT_${lib_corner}*.lib*] {
  read_liberty $lib
}
foreach lib {fakeram7_64x256 fakeram7_128x64 fakeram_256x64 fakeram_512x8 \
               fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $platform/lib/NLDM/$lib.lib
}
# A block model's clock pins carry the insertion delay of the block's own clock tree
# (min_clock_tree_path and max_clock_tree_path, rise): cell -> pin -> {min max}, in ps (the
# unit of write_timing_model).
proc block_clock_trees {lib_files} {
  set trees [dict create]
  foreach lib $lib_files {
    set fh [open $lib]
    set cell ""
    set pin ""
    set kind ""
    set rise 0
    while {[gets $fh line] >= 0} {
      if {[regexp {^\s*cell\s*\(\s*"?([^")]+)"?\s*\)} $line -> name]} {
        set cell $name
      } elseif {[regexp {^\s*pin\s*\(\s*"?([^")]+)"?\s*\)} $line -> name]} {
        set pin $name
      } elseif {[regexp {timing_type\s*:\s*(min|max)_clock_tree_path} $line -> mm]} {
        set kind $mm
      } elseif {$kind ne "" && [regexp {^\s*cell_rise} $line]} {
        set rise 1
      } elseif {$rise && [regexp {values\s*\(\s*"([^",]+)} $line -> value]} {
        dict set trees $cell $pin $kind $value
        set kind ""
        set rise 0
      }
    }
    close $fh
  }
  return $trees
}

set block_trees [dict create]
if {[info exists ::env(NJ_BLOCK_LIBS)] && $::env(NJ_BLOCK_LIBS) ne ""} {
  foreach lib $::env(NJ_BLOCK_LIBS) {
    read_liberty $lib
    puts "BLOCK MODEL $lib"
  }
  set block_trees [block_clock_trees $::env(NJ_BLOCK_LIBS)]
}
read_verilog $::env(NJ_NETLIST)
link_design $::env(NJ_TOP)
read_sdc $::env(NJ_SDC)
# NJ_INS (ps, optional; make pnr-screen): clock latency on every register's clock pin while the
# ports keep the ideal clock, as after clock-tree synthesis in a layout, where the insertion
# delay is charged to every output leaving through logic after its flop.
# A block macro's clock pin instead gets the latency the parent's clock tree gives it plus
# the block's own insertion delay from its model, as the placed design times it (with ideal
# clocks OpenSTA takes a block's own insertion delay out of its arcs). NJ_BLOCK_CLOCK says
# where the parent's tree reaches the pin (integration guide, layout partitions):
#   root      at the clock root (0): the block is clocked from a port of its own that no
#             tree buffers, so its registers lag the root by its own insertion delay;
#   balanced  early by the block's insertion delay, so that its registers are clocked with
#             the parent's: the clock tree synthesis of a net with register and block sinks
#             builds the block branch first and delays the register branch behind it where
#             needed, so the parent's registers are at NJ_INS or at the largest block
#             insertion delay, whichever is later;
#   sink      at NJ_INS, like a register pin, the block's registers that much later.
if {[info exists ::env(NJ_INS)]} {
  set ins $::env(NJ_INS)
  set mode root
  if {[info exists ::env(NJ_BLOCK_CLOCK)] && $::env(NJ_BLOCK_CLOCK) ne ""} {
    set mode $::env(NJ_BLOCK_CLOCK)
  }
  if {[lsearch {root balanced sink} $mode] < 0} {
    error "NJ_BLOCK_CLOCK $mode: root, balanced or sink"
  }
  set regs {}
  set blocks {}
  foreach pin [all_registers -clock_pins] {
    set cell [get_property [get_cells -of_objects $pin] ref_name]
    set port [get_property $pin lib_pin_name]
    if {[dict exists $block_trees $cell $port]} {
      set tree [dict get $block_trees $cell $port]
      lappend blocks [list $pin $cell [dict get $tree min] [dict get $tree max]]
    } else {
      lappend regs $pin
    }
  }
  if {$mode eq "balanced"} {
    foreach block $blocks {
      set ins [expr {max($ins, [lindex $block 3])}]
    }
  }
  foreach block $blocks {
    lassign $block pin cell tmin tmax
    set at [dict get [dict create root 0.0 sink $ins balanced [expr {$ins - $tmax}]] $mode]
    set_clock_latency -max [expr {$at + $tmax}] $pin
    set_clock_latency -min [expr {$at + $tmin}] $pin
    puts [format "BLOCK CLOCK %s (%s): pin at %.1f ps (%s), its registers at %.1f to %.1f ps" \
            [get_full_name $pin] $cell $at $mode [expr {$at + $tmin}] [expr {$at + $tmax}]]
  }
  set_clock_latency $ins $regs
  puts [format "INSERTION %.1f ps on the register clock pins (%d)" $ins [llength $regs]]
}
puts "CORNER $corner ($delay delay)"
foreach group {clk soc_clk} {
  if {[llength [get_clocks -quiet $group]]} {
    puts "CLOCK $group"
    report_checks -path_delay $delay -path_group $group -group_path_count 2000 \
      -endpoint_path_count 1 -format end
    report_checks -path_delay $delay -path_group $group -group_path_count 10 \
      -fields {fanout} -digits 1
  }
}
# The synchronizer chains' stage-to-stage paths (the SDC's sync_from and sync_to, bounded by
# its set_max_delay), reported apart so that their slack is seen whatever the window above.
if {[info exists sync_from] && [llength $sync_from]} {
  set sync_paths [find_timing_paths -path_delay $delay -from $sync_from -to $sync_to \
                    -group_path_count [llength $sync_to] -endpoint_path_count 1]
  set sync_worst ""
  foreach path_end $sync_paths {
    set slack [get_property $path_end slack]
    if {$sync_worst eq "" || $slack < $sync_worst} {
      set sync_worst $slack
      set sync_path $path_end
    }
  }
  puts [format "SYNC STAGES %d paths (set_max_delay %s), worst slack %.1f ps" \
          [llength $sync_paths] $sync_stage_max $sync_worst]
  sta::report_path_ends [list $sync_path]
}
