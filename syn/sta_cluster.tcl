# Assembled timing of the cluster (make sta-cluster): the synthesized partition netlists of
# make synth and the top-level netlist (nj_cluster synthesized with the partitions as black
# boxes) linked into one design and timed by OpenSTA with syn/nj_cluster.sdc, before
# placement (ideal clocks, no wires). Environment: NJ_NETLISTS (top-level netlist first,
# then the partitions), NJ_SDC, NJ_CORNER (WC: setup at the slow corner, the default; BC:
# hold at the fast corner), NJ_SLACK (endpoints up to this slack are classified, ps).
# Reports the worst slack per clock and per group (inside one partition, between two
# partitions or a partition and the top level, clock-domain crossings, cluster ports) and
# the ten worst paths between partitions.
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
foreach netlist $::env(NJ_NETLISTS) {
  read_verilog $netlist
}
link_design nj_cluster
read_sdc $::env(NJ_SDC)
puts "CORNER $corner ($delay delay), [llength [get_cells -hierarchical *]] instances"

# The partition of a pin: its top-level instance (the top level's own cells have none).
proc partition_of {pin} {
  set name [get_full_name $pin]
  set cut [string first / $name]
  if {$cut < 0} {
    return top
  }
  return [string range $name 0 [expr {$cut - 1}]]
}

proc group_of {path_end} {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set start_clock [get_property $path_end startpoint_clock]
  set end_clock [get_property $path_end endpoint_clock]
  if {[get_name $start_clock] ne [get_name $end_clock]} {
    return crossing
  }
  if {[get_property $start direction] eq "input" && [partition_of $start] eq "top" ||
      [get_property $end direction] eq "output" && [partition_of $end] eq "top"} {
    return ports
  }
  if {[partition_of $start] eq [partition_of $end]} {
    return inside
  }
  return between
}

set limit 300
if {[info exists ::env(NJ_SLACK)]} {
  set limit $::env(NJ_SLACK)
}
set ends [find_timing_paths -path_delay $delay -group_path_count 1000000 \
            -endpoint_path_count 1 -slack_max $limit]
array set worst {}
set between {}
foreach path_end $ends {
  set slack [get_property $path_end slack]
  set group [group_of $path_end]
  set clock [get_name [get_property $path_end endpoint_clock]]
  foreach key [list "clock $clock" "group $group"] {
    if {![info exists worst($key)] || $slack < $worst($key)} {
      set worst($key) $slack
    }
  }
  if {$group eq "between"} {
    lappend between [list $slack $path_end]
  }
}
puts "Endpoints with slack up to $limit ps: [llength $ends]"
foreach key {"clock clk" "clock soc_clk" "group inside" "group between" "group crossing"
             "group ports"} {
  if {[info exists worst($key)]} {
    puts [format "WORST %-16s %9.1f ps" $key $worst($key)]
  } else {
    puts [format "WORST %-16s    > %s ps" $key $limit]
  }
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
foreach item [lrange [lsort -real -index 0 $between] 0 9] {
  report_path_end [lindex $item 1]
}
