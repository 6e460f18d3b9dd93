# Assembled timing of the cluster (make sta-cluster): the synthesized partition netlists of
# make synth and the top-level netlist (nj_cluster synthesized with the partitions as black
# boxes) linked into one design and timed by OpenSTA with syn/nj_cluster.sdc, before
# placement (ideal clocks, no wires). Environment: NJ_NETLISTS (top-level netlist first,
# then the partitions), NJ_PARTITIONS (the partition modules), NJ_SDC, NJ_CORNER (WC: the
# slow corner, the default; BC: the fast corner), NJ_DELAY (max: setup, the default at WC;
# min: hold, the default at BC), NJ_SLACK (endpoints up to this slack are classified, ps;
# 300 for setup, 50 for hold by default).
# Reports the worst slack per clock, per group (inside one partition or inside the top
# level, between two partitions or a partition and the top level, clock-domain crossings,
# cluster ports, paths from the reset synchronizers, the synchronizer chains' stages) and
# inside each partition module, per boundary (sender and receiver partition module), the
# ten worst paths between partitions and the worst path of each boundary and other group.
set platform $::env(FLOW_HOME)/platforms/asap7
set corner WC
if {[info exists ::env(NJ_CORNER)]} {
  set corner $::env(NJ_CORNER)
}
set lib_corner [dict get {WC SS BC FF} $corner]
set delay [dict get {WC max BC min} $corner]
if {[info exists ::env(NJ_DELAY)] && $::env(NJ_DELAY) ne ""} {
  set delay $::env(NJ_DELAY)
}
foreach lib [glob $platform/lib/NLDM/*RVT_${lib_corner}*.lib*] {
  read_liberty $lib
}
foreach lib {fakeram7_64x256 fakeram7_128x64 fakeram_256x64 fakeram_512x8 \
               fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $platform/lib/NLDM/$lib.lib
}
foreach netlist $::env(NJ_NETLISTS) {
  read_verilog $netlist
}
link_design nj_cluster
read_sdc $::env(NJ_SDC)
puts "CORNER $corner ($delay delay), [llength [get_cells -hierarchical *]] instances"

# The partitions: the instances of the partition modules (NJ_PARTITIONS: the modules of
# make synth, or for a configuration synthesized whole the layout partitions of syn/pnr)
# anywhere in the hierarchy (they sit below nj_cluster_body and nj_tcdm), by full instance
# name; a module synthesized with the rest keeps its name with the instance's path after a
# "$". A pin belongs to the outermost partition instance above it (nj_fpss holds nj_fpu,
# nj_dma its four blocks); the top level's own cells and glue modules (synchronizers, CDC
# bridges, TCDM control) are "top".
set partition_inst [dict create]
foreach module $::env(NJ_PARTITIONS) {
  foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ $module*" *] {
    set ref [get_property $cell ref_name]
    if {$ref eq $module || [string match "${module}\$*" $ref]} {
      dict set partition_inst [get_full_name $cell] $module
    }
  }
}
puts "PARTITIONS [dict size $partition_inst] instances of [llength $::env(NJ_PARTITIONS)] modules"

# The reset synchronizers (nj_rst_sync, in the top level and in partitions): their outputs
# are the reset trees, unbuffered before placement (one net to every flop of the domain),
# and they also reach data pins (clock-gate enables, synchronous clears). Those paths are
# their own group, "reset", left to the placed design like the partitions' reset ports.
set reset_sync_inst [dict create]
foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ nj_rst_sync*" *] {
  dict set reset_sync_inst [get_full_name $cell] 1
}
puts "RESET SYNCHRONIZERS [dict size $reset_sync_inst]"

proc in_reset_sync {pin} {
  global reset_sync_inst
  set names [split [get_full_name $pin] /]
  set prefix ""
  foreach name [lrange $names 0 end-1] {
    set prefix [expr {$prefix eq "" ? $name : "$prefix/$name"}]
    if {[dict exists $reset_sync_inst $prefix]} {
      return 1
    }
  }
  return 0
}

proc partition_of {pin} {
  global partition_inst
  set names [split [get_full_name $pin] /]
  set prefix ""
  foreach name [lrange $names 0 end-1] {
    set prefix [expr {$prefix eq "" ? $name : "$prefix/$name"}]
    if {[dict exists $partition_inst $prefix]} {
      return $prefix
    }
  }
  return top
}

proc clock_name {clock} {
  if {$clock eq "" || $clock eq "NULL"} {
    return none
  }
  return [get_name $clock]
}

proc group_of {path_end} {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set start_clock [clock_name [get_property $path_end startpoint_clock]]
  set end_clock [clock_name [get_property $path_end endpoint_clock]]
  if {[in_reset_sync $start]} {
    return reset
  }
  if {$start_clock ne $end_clock} {
    return crossing
  }
  if {[get_property $start is_port] || [get_property $end is_port]} {
    return ports
  }
  if {[partition_of $start] eq [partition_of $end]} {
    return inside
  }
  return between
}

# Hold slack before placement is small at nearly every flop (ideal clocks, no wires), so
# hold classifies a narrower window by default.
set limit [dict get {max 300 min 50} $delay]
if {[info exists ::env(NJ_SLACK)]} {
  set limit $::env(NJ_SLACK)
}
# The clock groups only (crossings with their maximum delay are in the capture clock's
# group): the recovery and removal checks of the reset trees (asynchronous group) are left
# to the placed design, as in the partition timing, since the trees are unbuffered here.
set ends [find_timing_paths -path_delay $delay -path_group {clk soc_clk} \
            -group_path_count 1000000 -endpoint_path_count 1 -slack_max $limit]
array set worst {}
set between {}
foreach path_end $ends {
  set slack [get_property $path_end slack]
  set group [group_of $path_end]
  set clock [clock_name [get_property $path_end endpoint_clock]]
  set keys [list "clock $clock" "group $group"]
  if {$group eq "inside"} {
    set part [partition_of [get_property $path_end endpoint]]
    lappend keys "inside [dict get [dict merge {top top} $partition_inst] $part]"
  }
  foreach key $keys {
    if {![info exists worst($key)] || $slack < $worst($key)} {
      set worst($key) $slack
      set worst_path($key) $path_end
    }
  }
  if {$group eq "between"} {
    lappend between [list $slack $path_end]
    set start_part [partition_of [get_property $path_end startpoint]]
    set end_part [partition_of [get_property $path_end endpoint]]
    set names [dict merge {top top} $partition_inst]
    set key "[dict get $names $start_part] -> [dict get $names $end_part]"
    if {![info exists boundary($key)] || $slack < $boundary($key)} {
      set boundary($key) $slack
      set boundary_path($key) $path_end
    }
  }
}
puts "Endpoints with slack up to $limit ps: [llength $ends]"
foreach key {"clock clk" "clock soc_clk" "group inside" "group between" "group crossing"
             "group ports" "group reset"} {
  if {[info exists worst($key)]} {
    puts [format "WORST %-16s %9.1f ps" $key $worst($key)]
  } else {
    puts [format "WORST %-16s    > %s ps" $key $limit]
  }
}
foreach key [lsort [array names worst "inside *"]] {
  puts [format "WORST %-28s %9.1f ps" $key $worst($key)]
}
# Worst slack per boundary (sender module -> receiver module) within the window, worst first.
set boundaries {}
foreach key [array names boundary] {
  lappend boundaries [list $boundary($key) $key]
}
foreach item [lsort -real -index 0 $boundaries] {
  puts [format "BOUNDARY %-40s %9.1f ps" [lindex $item 1] [lindex $item 0]]
}
puts "TEN WORST PATHS BETWEEN PARTITIONS"
foreach item [lrange [lsort -real -index 0 $between] 0 9] {
  set path_end [lindex $item 1]
  puts [format "%9.1f ps  %s (%s) -> %s (%s)" [lindex $item 0] \
          [get_full_name [get_property $path_end startpoint]] \
          [partition_of [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]] \
          [partition_of [get_property $path_end endpoint]]]
}
set worst_between {}
foreach item [lrange [lsort -real -index 0 $between] 0 9] {
  lappend worst_between [lindex $item 1]
}
sta::report_path_ends $worst_between
puts "WORST PATH OF EACH BOUNDARY"
foreach item [lsort -real -index 0 $boundaries] {
  puts "BOUNDARY [lindex $item 1]"
  sta::report_path_ends [list $boundary_path([lindex $item 1])]
}
puts "WORST PATH OF EACH GROUP"
foreach key {"group inside" "group crossing" "group ports" "group reset"} {
  if {[info exists worst_path($key)]} {
    puts "GROUP [lindex $key 1]"
    sta::report_path_ends [list $worst_path($key)]
  }
}
# The synchronizer chains' stage-to-stage paths (the SDC's sync_from and sync_to, bounded by
# its set_max_delay), last: a new search frees the path ends of the one above.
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
  puts [format "WORST %-16s %9.1f ps (%d stage-to-stage paths, set_max_delay %s)" \
          "group sync" $sync_worst [llength $sync_paths] $sync_stage_max]
}
if {[info exists sync_path]} {
  puts "GROUP sync"
  sta::report_path_ends [list $sync_path]
}
