# ============================================================================
# pnr_signoff.tcl
# Sign-off figures of a routed block, by corner
# ============================================================================

# Sourced by the flow after its final report, with the extracted parasitics
# of the routed design loaded. Each line is a name and one value.

set signoff_file $::env(REPORTS_DIR)/6_grf_signoff.rpt
set block        [ord::get_db_block]
set micron       [$block getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

# Fillers, taps and decaps have no function and are left out, as in the
# netlist that is written for equivalence.
set physical_only {}
foreach master [find_physical_only_masters] {
  if {[catch {$master getName} name]} {
    set name $master
  }
  dict set physical_only $name 1
}

set cell_count  0
set macro_count 0
set cell_area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical_only [$master getName]]} {
    continue
  }
  incr cell_count
  if {[$master isBlock]} {
    incr macro_count
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($micron * $micron)}]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal or clock net with two or more pins must carry a wire
set net_count     0
set unrouted      {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

# ----------------------------------------------------------------------------
# Timing by corner
# ----------------------------------------------------------------------------

set lines {}
lappend lines [format "%-24s %s" design $::env(DESIGN_NAME)]
lappend lines [format "%-24s %d" cells $cell_count]
lappend lines [format "%-24s %d" macros $macro_count]
lappend lines [format "%-24s %.1f" area_um2 $cell_area]
lappend lines [format "%-24s %.1f" utilization [expr {100.0 * $cell_area / $core_area}]]
lappend lines [format "%-24s %d" routed_nets [expr {$net_count - [llength $unrouted]}]]
lappend lines [format "%-24s %d" unrouted_nets [llength $unrouted]]
foreach corner $::env(CORNERS) {
  lappend lines [format "%-24s %.1f" setup_slack_$corner [worst_slack -max -corner $corner]]
  lappend lines [format "%-24s %.1f" hold_slack_$corner [worst_slack -min -corner $corner]]
}

foreach name [lrange $unrouted 0 9] {
  lappend lines [format "%-24s %s" unrouted_net $name]
}

set channel [open $signoff_file w]
puts $channel [join $lines "\n"]
close $channel
puts [join $lines "\n"]
