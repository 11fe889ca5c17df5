# Synthesis area and timing report

foreach name {REPORT_LIBS REPORT_NETLIST REPORT_SDC REPORT_FILE} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "error: $name is not set"
    exit 1
  }
}

set units {
  pbm_ingress pbm_tail_writer pbm_page_alloc pbm_lookahead
  pbm_replenish pbm_mem_port pbm_head_egress pbm_regs
}
set path_count 20

# Read the slow corner and the netlist
puts "report: reading the WC libraries"
foreach lib $::env(REPORT_LIBS) {
  read_liberty $lib
}
puts "report: reading $::env(REPORT_NETLIST)"
read_verilog $::env(REPORT_NETLIST)
link_design pbm_top
read_sdc $::env(REPORT_SDC)

# Time data pins only, because the reset has no buffer tree before placement.
set sta_recovery_removal_checks_enabled 0

# Map every cell to its source line
# Yosys writes a src attribute above each cell it can trace to the RTL.
puts "report: reading source attributes"
array set cell_source {}
set module ""
set source ""
set netlist [open $::env(REPORT_NETLIST) r]
while {[gets $netlist line] >= 0} {
  if {[regexp {^\s*module\s+(\S+)} $line -> name]} {
    set module [string trimleft $name \\]
    set source ""
  } elseif {[regexp {^\s*\(\*.*src = "([^"]*)"} $line -> found]} {
    set source $found
  } elseif {[regexp {^\s*\(\*} $line]} {
  } elseif {[regexp {^\s*(\S+)\s+(\\\S+|[A-Za-z_]\S*)\s*\($} $line -> type name]} {
    if {$source ne ""} {
      set cell_source($module,[string trimleft $name \\]) $source
    }
    set source ""
  } elseif {![regexp {^\s*$} $line]} {
    set source ""
  }
}
close $netlist

proc source_of {pin} {
  global cell_source
  set cell [get_cells -of_objects $pin]
  if {$cell eq ""} {
    return "port"
  }
  set parent_module pbm_top
  set local [get_name $cell]
  set path [get_full_name $cell]
  set prefix ""
  foreach part [lrange [split $path /] 0 end-1] {
    append prefix $part
    set parent [get_cells -quiet $prefix]
    if {$parent ne "" && [get_property $parent is_hierarchical]} {
      set parent_module [get_property $parent ref_name]
      set local [string range $path [expr {[string length $prefix] + 1}] end]
    }
    append prefix /
  }
  if {[info exists cell_source($parent_module,$local)]} {
    return $cell_source($parent_module,$local)
  }
  return "no source attribute"
}

proc unit_of {path} {
  set top [lindex [split $path /] 0]
  set cell [get_cells -quiet $top]
  if {$cell ne "" && [get_property $cell is_hierarchical]} {
    return [lindex [split [get_property $cell ref_name] "\$"] 0]
  }
  return top
}

# Sum cells and area by unit
puts "report: summing area"
foreach unit [concat $units top] {
  set cells($unit) 0
  set area($unit) 0.0
  set macros($unit) 0
  set macro_area($unit) 0.0
}
set foreign 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set unit [unit_of [get_full_name $cell]]
  if {![info exists cells($unit)]} {
    set foreign 1
    set cells($unit) 0
    set area($unit) 0.0
    set macros($unit) 0
    set macro_area($unit) 0.0
  }
  set lib_cell [get_property $cell liberty_cell]
  set cell_area [get_property $lib_cell area]
  if {[get_property $lib_cell is_memory]} {
    incr macros($unit)
    set macro_area($unit) [expr {$macro_area($unit) + $cell_area}]
  } else {
    incr cells($unit)
    set area($unit) [expr {$area($unit) + $cell_area}]
  }
}
if {$foreign} {
  puts "error: cells outside the known units"
  exit 1
}

set report [open $::env(REPORT_FILE) w]
puts $report "Armadale-PBM synthesis report"
puts $report ""
puts $report "netlist: $::env(REPORT_NETLIST)"
puts $report "constraints: $::env(REPORT_SDC)"
puts $report "corner: WC (ASAP7 RVT SS, 0.63 V, 100 C) with the macro Liberty"
puts $report [format "clock: clk_i %.0f ps" [get_property [get_clocks clk_i] period]]
puts $report "wires: none (netlist before placement)"

# Area table
puts $report ""
puts $report "## Area by unit"
puts $report ""
puts $report [format "%-18s %10s %14s" unit cells area_um2]
set total_cells 0
set total_area 0.0
set all_macros 0
set all_macro_area 0.0
foreach unit [concat $units top] {
  set label [expr {$unit eq "top" ? "top_level" : $unit}]
  puts $report [format "%-18s %10d %14.2f" $label $cells($unit) $area($unit)]
  incr total_cells $cells($unit)
  set total_area [expr {$total_area + $area($unit)}]
  incr all_macros $macros($unit)
  set all_macro_area [expr {$all_macro_area + $macro_area($unit)}]
}
puts $report [format "%-18s %10d %14.2f" ram_macros $all_macros $all_macro_area]
puts $report [format "%-18s %10d %14.2f" total \
  [expr {$total_cells + $all_macros}] [expr {$total_area + $all_macro_area}]]
puts $report ""
puts $report "Unit rows count standard cells only. The RAM macros are\
  fakeregfile_128x64 tiles, placed in these units:"
puts $report ""
puts $report [format "%-18s %10s %14s" unit macros area_um2]
foreach unit [concat $units top] {
  if {$macros($unit) > 0} {
    puts $report [format "%-18s %10d %14.2f" $unit $macros($unit) $macro_area($unit)]
  }
}

# Slack summary
puts "report: timing"
set worst [sta::worst_slack_cmd max]
puts $report ""
puts $report "## Worst setup slack"
puts $report ""
puts $report [format "worst setup slack: %.1f ps" $worst]
puts $report [format "total negative slack: %.1f ps" [sta::total_negative_slack_cmd max]]
puts $report "failing setup endpoints: [sta::endpoint_violation_count max]"

# Path summary
set paths [find_timing_paths -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]
puts $report ""
puts $report "## Worst setup paths"
puts $report ""
puts $report "[llength $paths] paths, one for each endpoint."
puts $report ""
set index 0
foreach path $paths {
  incr index
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  puts $report [format "%2d slack %.1f ps" $index [get_property $path slack]]
  puts $report "   from [get_full_name $start] ([source_of $start])"
  puts $report "   to   [get_full_name $end] ([source_of $end])"
}
close $report

# Path details
report_checks -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} \
  -digits 1 > $::env(REPORT_FILE).paths
set report [open $::env(REPORT_FILE) a]
puts $report ""
puts $report "## Path details"
puts $report ""
set details [open $::env(REPORT_FILE).paths r]
puts -nonewline $report [read $details]
close $details
close $report
file delete $::env(REPORT_FILE).paths
puts "report: wrote $::env(REPORT_FILE)"
