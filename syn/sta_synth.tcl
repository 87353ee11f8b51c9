# Setup timing of the synthesized netlist at the slow corner, before placement.
# Clocks are ideal and wires have no load, so the figure bounds logic depth only.
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeram7_256x256.lib
read_liberty $platform/lib/NLDM/fakeram7_128x64.lib
read_verilog $::env(THN_NETLIST)
link_design $::env(THN_UNIT)
read_sdc $::env(THN_SDC)

# Reset paths are timed only after layout, because the reset nets have no buffers before placement.
set reset_sources [get_ports -quiet {i_rst_n i_aon_rst_n i_presetn}]
foreach cell [get_cells -quiet -hierarchical *stage_r*] {
  if {[string match *rst_sync* [get_full_name $cell]]} {
    lappend reset_sources $cell
  }
}
set_false_path -from $reset_sources

report_checks -path_delay max -group_path_count 3 -digits 1
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 \
  -slack_max 150 -format end -digits 1

# BRIDGE
# Every path between the two clocks is listed by endpoint with its max-delay
# requirement, which shows that the bounds are timed.
if {[llength [get_clocks -quiet {core_clk apb_clk}]] == 2} {
  foreach {from to} {apb_clk core_clk core_clk apb_clk} {
    report_checks -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 1000 -endpoint_path_count 1 -format end -digits 1
  }
}

report_worst_slack -max -digits 1
report_tns -digits 1

# PARTITION CROSSINGS
# With THN_CROSS_LIMIT set, the worst path of every endpoint below that slack
# is listed with the partitions it passes through, by instance name, and the
# time it spends in each (in the first one from the startpoint's output). The
# tree of syn/partition.mk comes in THN_TREE. A child is found at the first
# instance in the path that is named after it, and a path outside every child
# is named after the unit.
proc thn_partition {tree unit name} {
  set parent $unit
  set scope {}
  while {[dict exists $tree $parent]} {
    set first {}
    foreach child [dict get $tree $parent] {
      set prefix [expr {$parent eq "thn_top" ? "thn_" : "${parent}_"}]
      set instance u_[string range $child [string length $prefix] end]
      if {[regexp -indices "(^|\[/.\])$instance\[/.\]" $name match]
          && ($first eq {} || [lindex $match 1] < [lindex $first 1])} {
        set first [list $child [lindex $match 1]]
      }
    }
    if {$first eq {}} {
      break
    }
    lassign $first parent end
    lappend scope [string range $name 0 [expr {$end - 1}]]
    set name [string range $name [expr {$end + 1}] end]
  }
  return [expr {$scope eq {} ? $unit : [join $scope /]}]
}

if {[info exists ::env(THN_CROSS_LIMIT)]} {
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                        -endpoint_path_count 1 -slack_max $::env(THN_CROSS_LIMIT) -sort_by_slack] {
    set parts {}
    set entries {}
    foreach point [get_property $path_end points] {
      set part [thn_partition $::env(THN_TREE) $::env(THN_UNIT) [get_full_name [get_property $point pin]]]
      set arrival [get_property $point arrival]
      if {[lindex $parts end] ne $part} {
        lappend parts $part
        lappend entries $arrival
      }
    }
    lappend entries $arrival
    set shares {}
    foreach part $parts entry [lrange $entries 0 end-1] next [lrange $entries 1 end] {
      lappend shares [format "%s %.1f" $part [expr {$next - $entry}]]
    }
    puts [format "path %.1f %s -> %s : %s" [get_property $path_end slack] \
              [get_full_name [get_property $path_end startpoint]] \
              [get_full_name [get_property $path_end endpoint]] [join $shares " > "]]
  }
}
