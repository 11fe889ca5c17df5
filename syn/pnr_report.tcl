# Layout check

foreach name {PNR_WC_LIBS PNR_BC_LIBS PNR_RESULTS PNR_REPORTS PNR_REPORT PNR_TOP PNR_SIZE} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "error: $name is not set"
    exit 1
  }
}
set results $::env(PNR_RESULTS)
set top $::env(PNR_TOP)
set failures {}

# Read both corners, the routed database and its parasitics
set corners {WC BC}
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(PNR_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
foreach file [list $results/6_final.odb $results/6_final.sdc $results/6_final.spef] {
  if {![file exists $file]} {
    puts "error: $file is missing"
    exit 1
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

set report [open $::env(PNR_REPORT) w]
puts $report "Armadale-PBM layout report for $top"
puts $report ""
puts $report "size: $::env(PNR_SIZE)"
puts $report [format "clock: clk_i %.0f ps, propagated through the clock tree" \
  [get_property [get_clocks clk_i] period]]
puts $report "parasitics: 6_final.spef, extracted from the routed wires"

# Count cells and find the die
set block [ord::get_db_block]
set cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
set die [$block getDieArea]
set micron [$block getDbUnitsPerMicron]
puts $report ""
puts $report "## Layout"
puts $report ""
puts $report "standard cells: $cells"
puts $report "macros: $macros"
puts $report [format "die: %.1f x %.1f um" \
  [expr {double([$die dx]) / $micron}] [expr {double([$die dy]) / $micron}]]

# Find nets without wires
# A signal net with a driver and a load must have routed wire.
set unrouted 0
set unrouted_names {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {[llength $unrouted_names] < 10} {
      lappend unrouted_names [$net getName]
    }
  }
}
puts $report "unrouted nets: $unrouted"
foreach name $unrouted_names {
  puts $report "  unrouted: $name"
}
if {$unrouted > 0} {
  lappend failures "$unrouted nets are not routed"
}

# Count the router's violations
set drc_file $::env(PNR_REPORTS)/5_route_drc.rpt
if {![file exists $drc_file]} {
  puts "error: $drc_file is missing"
  exit 1
}
set drc_channel [open $drc_file r]
set violations [regexp -all -line {^\s*violation type:} [read $drc_channel]]
close $drc_channel
puts $report "router DRC violations: $violations"
if {$violations > 0} {
  lappend failures "the router left $violations DRC violations"
}

# Time every check at both corners
proc check_paths {check corner count args} {
  set delay [expr {$check in {setup recovery} ? "max" : "min"}]
  set group [expr {$check in {setup hold} ? "clk_i" : "asynchronous"}]
  return [find_timing_paths -path_delay $delay -scenes $corner -path_group $group \
    -group_path_count $count -endpoint_path_count 1 -sort_by_slack {*}$args]
}

puts $report ""
puts $report "## Timing"
puts $report ""
set checked {}
foreach check {setup hold recovery removal} {
  foreach corner $corners {
    set paths [check_paths $check $corner 1]
    if {[llength $paths] == 0} {
      if {$check in {setup hold}} {
        lappend failures "no $check path at $corner"
      }
      puts $report "$check $corner: no path"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    set failing [llength [check_paths $check $corner 20000 -slack_max -1e-3]]
    puts $report [format "%s %s: worst %.1f ps, %d failing endpoints" \
      $check $corner $slack $failing]
    if {$slack < 0} {
      lappend failures [format "%s slack at %s is %.1f ps" $check $corner $slack]
    }
    lappend checked [list $check $corner]
  }
}

# Report the worst path of each check
# Each search frees the paths of the last, so every path is found again
# just before it is written.
puts $report ""
puts $report "## Path details"
puts $report ""
close $report
foreach item $checked {
  set path [check_paths {*}$item 1]
  sta::redirect_file_append_begin $::env(PNR_REPORT)
  sta::report_path_ends $path
  sta::redirect_file_end
}

# Give the verdict
set report [open $::env(PNR_REPORT) a]
puts $report ""
puts $report "## Verdict"
puts $report ""
if {[llength $failures] == 0} {
  puts $report "passed"
} else {
  foreach failure $failures {
    puts $report "FAILED: $failure"
  }
}
close $report
foreach failure $failures {
  puts "pnr: $top: $failure"
}
exit [expr {[llength $failures] > 0}]
