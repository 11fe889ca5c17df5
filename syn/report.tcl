# Synthesis area and timing report

foreach name {
  REPORT_WC_LIBS REPORT_BC_LIBS REPORT_ODB REPORT_NETLIST REPORT_SDC REPORT_FILE REPORT_TOP REPORT_DONT_USE
} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "error: $name is not set"
    exit 1
  }
}

# A unit synthesized on its own is reported by the submodules below it
set top $::env(REPORT_TOP)
set units {}
if {$top eq "pbm_top"} {
  set units {
    pbm_ingress pbm_tail_writer pbm_page_alloc pbm_lookahead
    pbm_replenish pbm_mem_port pbm_head_egress pbm_regs
  }
}
set path_count 10
set max_fanout 16
set path_search 20000

# Read the slow and fast corners and the netlist
# The database is read flat, because the resizer does not yet work on a
# hierarchical one. Units are found from the instance paths instead.
set corners {WC BC}
define_corners {*}$corners
foreach corner $corners {
  puts "report: reading the $corner libraries"
  foreach lib $::env(REPORT_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
puts "report: reading $::env(REPORT_ODB)"
read_db $::env(REPORT_ODB)
read_sdc $::env(REPORT_SDC)

# Time the reset pins of the flops
set sta_recovery_removal_checks_enabled 1

# Map every cell to its source line
# Yosys writes a src attribute above each cell it can trace to the RTL. The
# front end names each module after its instance path below the top, which
# links the flat instance names back to their modules.
puts "report: reading source attributes"
array set cell_source {}
array set path_module {}
set module ""
set source ""
set netlist [open $::env(REPORT_NETLIST) r]
while {[gets $netlist line] >= 0} {
  if {[regexp {^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)} $line -> name]} {
    set module [string trimleft $name \\]
    set source ""
    if {$module eq $top} {
      set path_module() $module
    } elseif {[regexp "^\[^\$\]+\\\$[string map {. \\.} $top]\\.(.+)\$" $module -> path]} {
      set path_module($path) $module
    }
  } elseif {[regexp {^\s*\(\*.*src = "([^"|]*)} $line -> found]} {
    set source [file tail $found]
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

if {$top ne "pbm_top"} {
  foreach path [array names path_module] {
    if {$path ne "" && [string first . $path] < 0} {
      lappend units [lindex [split $path_module($path) "\$"] 0]
    }
  }
  set units [lsort -unique $units]
}

# Split a flat instance name into its module instance path and local name
proc split_path {name} {
  global path_module
  set parts [split $name /]
  for {set count [expr {[llength $parts] - 1}]} {$count > 0} {incr count -1} {
    set path [join [lrange $parts 0 [expr {$count - 1}]] .]
    if {[info exists path_module($path)]} {
      return [list $path [join [lrange $parts $count end] /]]
    }
  }
  return [list "" $name]
}

proc source_of {pin} {
  global cell_source path_module
  if {[get_ports -quiet [get_full_name $pin]] ne ""} {
    return "port"
  }
  lassign [split_path [get_full_name [get_cells -of_objects $pin]]] path local
  if {[info exists path_module($path)]} {
    set key "$path_module($path),$local"
    if {[info exists cell_source($key)]} {
      return $cell_source($key)
    }
  }
  return "no source attribute"
}

proc unit_of {name} {
  global units path_module
  set first [lindex [split $name /] 0]
  if {[info exists path_module($first)]} {
    set unit [lindex [split $path_module($first) "\$"] 0]
    if {[lsearch -exact $units $unit] >= 0} {
      return $unit
    }
  }
  return top
}

# Name a path by its end registers, without bit indices
proc family_of {pin} {
  if {[get_ports -quiet [get_full_name $pin]] ne ""} {
    set name [get_full_name $pin]
  } else {
    set name [get_full_name [get_cells -of_objects $pin]]
  }
  regsub -all {\[[0-9]+\]} $name {[]} name
  regsub -all {_[0-9]+_} $name {_N_} name
  return $name
}

# Count the cells between the start and the end of a path
proc logic_levels {path} {
  set points [get_property $path points]
  set levels 0
  foreach point [lrange $points 1 end-1] {
    if {[get_property [get_property $point pin] direction] eq "output"} {
      incr levels
    }
  }
  return $levels
}

# Find the worst path of one check at one corner
# Setup and hold are the paths captured by clk_i, and recovery and removal
# those of the asynchronous group. Each search frees the paths of the last.
proc check_paths {check corner count args} {
  set delay [expr {$check in {setup recovery} ? "max" : "min"}]
  set group [expr {$check in {setup hold} ? "clk_i" : "asynchronous"}]
  return [find_timing_paths -path_delay $delay -scenes $corner -path_group $group \
    -group_path_count $count -endpoint_path_count 1 -sort_by_slack {*}$args]
}

# Give the worst slack and the failing endpoints (up to the search limit)
proc worst_check {check corner} {
  global path_search
  set paths [check_paths $check $corner 1]
  if {[llength $paths] == 0} {
    return {}
  }
  set slack [get_property [lindex $paths 0] slack]
  set failing [llength [check_paths $check $corner $path_search -slack_max -1e-3]]
  return [list $slack $failing]
}

# Sum cells and area by unit
puts "report: summing area"
foreach unit [concat $units top] {
  set cells($unit) 0
  set area($unit) 0.0
  set macros($unit) 0
  set macro_area($unit) 0.0
}
set async_flops 0
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  if {![info exists cells($unit)]} {
    puts "error: cell [get_full_name $cell] is outside the known units"
    exit 1
  }
  set lib_cell [get_property $cell liberty_cell]
  set cell_area [get_property $lib_cell area]
  if {[string match DFFASR* [get_name $lib_cell]]} {
    incr async_flops
  }
  if {[get_property $lib_cell is_memory]} {
    incr macros($unit)
    set macro_area($unit) [expr {$macro_area($unit) + $cell_area}]
  } else {
    incr cells($unit)
    set area($unit) [expr {$area($unit) + $cell_area}]
  }
}

set report [open $::env(REPORT_FILE) w]
puts $report "Armadale-PBM synthesis report for $top"
puts $report ""
puts $report "netlist: $::env(REPORT_NETLIST)"
puts $report "constraints: $::env(REPORT_SDC)"
puts $report "corners: WC (ASAP7 RVT SS) and BC (ASAP7 RVT FF), both with the\
  one macro Liberty"
puts $report [format "clock: clk_i %.0f ps, ideal (no clock tree before placement)" \
  [get_property [get_clocks clk_i] period]]
puts $report "port delays: maximum for setup and recovery, minimum for hold and\
  removal, from the SDC"
puts $report "wires: none (netlist before placement, buffered as below)"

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

# Build the fanout trees
# The resizer clusters loads by place, so every instance is first put at a
# random point of a square as large as the design, with a fixed seed. The
# points only steer the trees. No wire parasitics are estimated, so the
# delays are those of the cells alone, as in the unbuffered netlist.
puts "report: buffering high-fanout nets"
set unbuffered_slack [lindex [worst_check setup WC] 0]
set unbuffered_recovery [lindex [worst_check recovery WC] 0]
set block [ord::get_db_block]
set instances [$block getInsts]
set before [llength $instances]
set design_area [expr {$total_area + $all_macro_area}]
set side [expr {int(sqrt($design_area) * [$block getDbUnitsPerMicron])}]
expr {srand(1)}
foreach instance $instances {
  $instance setLocation [expr {int(rand() * $side)}] [expr {int(rand() * $side)}]
  $instance setPlacementStatus PLACED
}
set_dont_use $::env(REPORT_DONT_USE)
buffer_ports
set_max_fanout $max_fanout [current_design]
repair_design
set inserted [expr {[llength [$block getInsts]] - $before}]

# Pad the hold paths
# A flop that drives a register-file macro pin with no cell between misses
# the macro's 50 ps hold time at the fast corner, so delay cells are added
# there as the layout flow adds them after the clock tree.
set unrepaired_hold [lindex [worst_check hold BC] 0]
set before_hold [llength [$block getInsts]]
repair_timing -hold
set hold_inserted [expr {[llength [$block getInsts]] - $before_hold}]

puts $report ""
puts $report "## Buffering"
puts $report ""
puts $report "The ports are buffered and repair_design builds buffer trees for\
  the nets over $max_fanout loads or over the Liberty slew and capacitance\
  limits, as the layout flow does after global placement. repair_timing then\
  pads the paths that miss hold at either corner, as the layout flow does\
  after clock tree synthesis. The area table above is from before buffering."
puts $report ""
puts $report "buffers inserted: $inserted"
puts $report "hold buffers inserted: $hold_inserted"
puts $report [format "worst hold slack before hold repair: %.1f ps" $unrepaired_hold]
puts $report [format "worst setup slack before buffering: %.1f ps" $unbuffered_slack]
if {$unbuffered_recovery ne ""} {
  puts $report [format "worst recovery slack before buffering: %.1f ps (one\
    port buffer drives the whole reset net)" $unbuffered_recovery]
}

# Slack summary
# The reset is timed through the buffer tree that repair_design built, with
# no wire delay, like every other net here.
puts "report: timing"
puts $report ""
puts $report "## Worst slack by corner"
puts $report ""
puts $report "asynchronous reset flops: $async_flops"
puts $report ""
set details {}
foreach check {setup hold recovery removal} {
  foreach corner $corners {
    set found [worst_check $check $corner]
    if {$found eq ""} {
      puts $report "$check $corner: no path"
      continue
    }
    lassign $found slack failing
    puts $report [format "%s %s: worst %.1f ps, %d failing endpoints" \
      $check $corner $slack $failing]
    if {$check ne "setup"} {
      lappend details [list $check $corner]
    }
  }
}
foreach corner $corners {
  foreach delay {max min} {
    puts $report [format "total negative slack %s %s: %.1f ps" $delay $corner \
      [total_negative_slack -corner $corner -$delay]]
  }
}

# Reset used as data
puts $report ""
puts $report "## Reset paths"
puts $report ""
puts $report "Setup at WC and hold at BC of the worst path from rst_ni to each\
  output port, and to the data pins of the registers."
puts $report ""
array set reset_min {}
foreach path [find_timing_paths -from [get_ports rst_ni] -path_delay min -scenes BC \
  -path_group clk_i -group_path_count $path_search -endpoint_path_count 1] {
  set end [get_full_name [get_property $path endpoint]]
  if {[get_ports -quiet $end] ne ""} {
    set reset_min($end) [get_property $path slack]
  }
}
set register_slack ""
set register_ends 0
foreach path [find_timing_paths -from [get_ports rst_ni] -path_delay max -scenes WC \
  -path_group clk_i -group_path_count $path_search -endpoint_path_count 1 -sort_by_slack] {
  set end [get_full_name [get_property $path endpoint]]
  set slack [get_property $path slack]
  if {[get_ports -quiet $end] ne ""} {
    puts $report [format "rst_ni to %s: setup WC %.1f ps, hold BC %s" $end $slack \
      [expr {[info exists reset_min($end)] ? [format "%.1f ps" $reset_min($end)] : "no path"}]]
  } else {
    incr register_ends
    if {$register_slack eq ""} {
      set register_slack $slack
    }
  }
}
if {$register_slack eq ""} {
  puts $report "rst_ni to register data pins: no path"
} else {
  puts $report [format "rst_ni to register data pins: setup WC %.1f ps, %d endpoints" \
    $register_slack $register_ends]
}

# Keep the worst path of each register pair
set paths [find_timing_paths -path_delay max -scenes WC -path_group clk_i \
  -group_path_count $path_search -endpoint_path_count 1 -sort_by_slack]
set kept {}
array set seen {}
set pairs 0
foreach path $paths {
  set key "[family_of [get_property $path startpoint]] [family_of [get_property $path endpoint]]"
  if {![info exists seen($key)]} {
    set seen($key) 1
    incr pairs
    if {[llength $kept] < $path_count} {
      lappend kept $path
    }
  }
}

puts $report ""
puts $report "## Worst setup paths"
puts $report ""
puts $report "The worst WC path of each pair of start and end registers, among\
  the $path_search worst endpoints, for the $path_count worst pairs."
puts $report ""
puts $report "register pairs: $pairs"
puts $report "paths listed: [llength $kept]"
puts $report ""
set index 0
foreach path $kept {
  incr index
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  puts $report [format "%2d slack %.1f ps, %d levels" $index [get_property $path slack] \
    [logic_levels $path]]
  puts $report "   from [get_full_name $start] ([source_of $start])"
  puts $report "   to   [get_full_name $end] ([source_of $end])"
}

# Path details
puts $report ""
puts $report "## Path details"
puts $report ""
close $report
sta::redirect_file_append_begin $::env(REPORT_FILE)
sta::report_path_ends $kept
sta::redirect_file_end

# Worst hold, recovery and removal paths
set report [open $::env(REPORT_FILE) a]
puts $report ""
puts $report "## Check details"
puts $report ""
puts $report "paths detailed: [llength $details]"
puts $report ""
close $report
foreach detail $details {
  set path [check_paths {*}$detail 1]
  sta::redirect_file_append_begin $::env(REPORT_FILE)
  sta::report_path_ends $path
  sta::redirect_file_end
}
puts "report: wrote $::env(REPORT_FILE)"
