# ============================================================================
# synth.tcl
# Synthesis, netlist checks and timing summary of one block
# ============================================================================

# gatesyn tools/synth.tcl -top T -list F.f -sdc S.sdc -out DIR -libs {..}
#   [-dont_use {..}] [-clock_gate CELL] [-reset PORT] [-threads N] [-stages DIR]
array set opt {-dont_use {} -clock_gate {} -reset {} -threads 1 -stages {}}
array set opt $argv
foreach name {-top -list -sdc -out -libs} {
  if {![info exists opt($name)]} {
    puts stderr "synth: $name is missing"
    exit 2
  }
}
foreach name [array names opt] {
  if {$name ni {-top -list -sdc -out -libs -dont_use -clock_gate -reset -threads -stages}} {
    puts stderr "synth: unknown option $name"
    exit 2
  }
}
set top $opt(-top)
set out $opt(-out)
file mkdir $out
set failures {}

proc names {objects} {
  lmap object [lrange $objects 0 9] {get_full_name $object}
}

proc fail {text} {
  lappend ::failures $text
  puts stderr "synth: FAIL $text"
}

# ----------------------------------------------------------------------------
# Libraries and sources
# ----------------------------------------------------------------------------

# Cell libraries (ps) ahead of the macros (ns), since the first sets the unit
foreach library $opt(-libs) {
  read_liberty $library
}

# The platform bars every clock gate. The one cell of the grf_clkgate
# wrapper is freed again, and the checks below refuse gates added by synthesis.
if {$opt(-dont_use) ne ""} {
  set_dont_use $opt(-dont_use)
}
if {$opt(-clock_gate) ne ""} {
  unset_dont_use $opt(-clock_gate)
}
set_thread_count $opt(-threads)

set channel [open $opt(-list) r]
set words [regsub -all -line {//.*$} [read $channel] {}]
close $channel
set rtl_options [list -top $top]
set sources {}
foreach word $words {
  if {[regexp {^\+incdir\+(.+)$} $word -> folder]} {
    lappend rtl_options -include [string trimright $folder +]
  } elseif {[string match {[-+]*} $word]} {
    puts stderr "synth: $opt(-list): $word is not understood"
    exit 2
  } else {
    lappend sources $word
  }
}
read_rtl {*}$rtl_options {*}$sources

if {$opt(-reset) ne ""} {
  set_reset_inputs $opt(-reset)
}

# Registers keep their polarity so that equivalence can pair them
set_design_rules -same_polarity

# Cells carry the path of their instance (u_lq/_123_), so that area and
# slack can be given by part. Logic is still optimised across the borders.
set_keep_hierarchy -all -across
read_sdc $opt(-sdc)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# Clock gates of a cell list. Registers have no cell before mapping and are
# left out.
proc gate_count {cells} {
  set count 0
  foreach cell [delete_from_list $cells [all_registers -cells]] {
    if {[get_property $cell ref_name] eq $::opt(-clock_gate)} {
      incr count
    }
  }
  return $count
}
set gates_placed [gate_count [get_cells -hierarchical *]]

# Parts are the instances of the top, whose cells carry their name (u_lq/).
# Hierarchical cells are gone after synthesis, so they are listed here.
set modules [dict create "(top)" $top]
foreach cell [get_cells -filter "is_hierarchical == true" *] {
  dict set modules [get_full_name $cell] [get_property $cell ref_name]
}

# The stages guide the equivalence checker and leave the netlist as it is
if {$opt(-stages) ne ""} {
  synthesize -stages $opt(-stages)
} else {
  synthesize
}

write_netlist -flat $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cell_usage.txt
report_estimate -path_count 4 > $out/estimate.txt
report_check_types -violators > $out/check_types.txt

# ----------------------------------------------------------------------------
# Netlist checks
# ----------------------------------------------------------------------------

set cells     [get_cells -hierarchical *]
set registers [all_registers -cells]
set latches   [all_registers -level_sensitive -cells]
set clocked   [all_registers -clock [get_clocks *] -cells]
set macros    [get_cells -hierarchical -filter "is_macro == true || is_memory == true" *]
set gates     [gate_count $cells]

set barred {}
set barred_cells [dict create]
foreach cell [get_lib_cells -filter "dont_use == true" *] {
  dict set barred_cells [get_name $cell] 1
}
foreach cell $cells {
  if {[dict exists $barred_cells [get_property $cell ref_name]]} {
    lappend barred $cell
  }
}

if {[llength $latches] > 0} {
  fail "[llength $latches] latches: [names $latches]"
}
if {[llength $clocked] != [llength $registers]} {
  fail "[expr {[llength $registers] - [llength $clocked]}] registers reached by no clock"
}
if {$gates != $gates_placed} {
  fail "$gates_placed clock gates in the RTL, $gates in the netlist"
}
if {[llength $barred] > 0} {
  fail "[llength $barred] barred cells: [names $barred]"
}

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------

# Bits of one register share a word (row_q[*][*]), which is shown by its worst
proc word_of {name} {
  regsub {\$_[A-Za-z0-9_]*_(/[A-Za-z0-9_]+)?$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# Endpoint lines of report_checks -format end: endpoint, slack and startpoint
proc endpoints {file args} {
  report_checks -path_count 1000000 -format end {*}$args > $file
  set channel [open $file r]
  set found {}
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack start]} {
      lappend found [list $endpoint $slack $start]
    }
  }
  close $channel
  return $found
}

set all_paths [endpoints $out/endpoints.txt]
if {[llength $all_paths] == 0} {
  fail "no timed endpoint"
}

# Paths from ports start at a budget, so those from registers and macros to
# registers are timed once more alone.
set starts [all_registers -clock_pins]
foreach macro $macros {
  lappend starts {*}[get_pins -of_objects $macro -filter "is_register_clock == true"]
}
set internal_paths [endpoints $out/internal.txt -from $starts -to [all_registers -data_pins]]

set estimate {none -}
set channel [open $out/estimate.txt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+):.* slack (\S+)$} $line -> start endpoint slack]
      && ([lindex $estimate 0] eq "none" || $slack < [lindex $estimate 0])} {
    set estimate [list $slack "[word_of $start] -> [word_of $endpoint]"]
  }
}
close $channel

# ----------------------------------------------------------------------------
# Parts
# ----------------------------------------------------------------------------

# Logic and ports of the top itself are the part (top)
proc part_of {name} {
  if {[regexp {^([^/]+)/} $name -> head] && [dict exists $::modules $head]} {
    return $head
  }
  return "(top)"
}

set area 0.0
set part_cells [dict create]
set part_area [dict create]
set part_slack [dict create]
foreach cell $cells {
  set part [part_of [get_full_name $cell]]
  set cell_area [get_property $cell area]
  if {$cell_area eq ""} {
    set cell_area 0.0
  }
  dict incr part_cells $part
  if {![dict exists $part_area $part]} {
    dict set part_area $part 0.0
  }
  dict set part_area $part [expr {[dict get $part_area $part] + $cell_area}]
  set area [expr {$area + $cell_area}]
}
foreach path $all_paths {
  set part [part_of [lindex $path 0]]
  if {![dict exists $part_slack $part]} {
    dict set part_slack $part [lindex $path 1]
  }
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

proc worst_lines {paths count} {
  set lines [list [format "    %10s  %-48s %s" slack endpoint startpoint]]
  set seen {}
  foreach path $paths {
    lassign $path endpoint slack start
    set word [word_of $endpoint]
    if {[dict exists $seen $word]} {
      continue
    }
    dict set seen $word 1
    lappend lines [format "    %10.1f  %-48s %s" $slack $word [word_of $start]]
    if {[dict size $seen] == $count} {
      break
    }
  }
  return $lines
}

proc ps {value} {
  if {$value eq "" || $value eq "none"} {
    return "none"
  }
  return [format "%.1f ps" $value]
}

set worst    [lindex $all_paths 0 1]
set internal [lindex $internal_paths 0 1]
set summary [list \
  "Synthesis of $top" "" \
  [format "%-24s %s" "file list" $opt(-list)] \
  [format "%-24s %s" "constraints" $opt(-sdc)] \
  [format "%-24s %d" "cells" [llength $cells]] \
  [format "%-24s %d" "registers" [llength $registers]] \
  [format "%-24s %d" "latches" [llength $latches]] \
  [format "%-24s %d" "macros" [llength $macros]] \
  [format "%-24s %d of %d kept" "clock gates" $gates $gates_placed] \
  [format "%-24s %.1f um2" "area" $area] \
  [format "%-24s %s" "worst slack" [ps $worst]] \
  [format "%-24s %s" "worst negative slack" [ps [expr {$worst eq "" ? "" : min(0.0, $worst)}]]] \
  [format "%-24s %s (%s)" "layout estimate slack" [ps [lindex $estimate 0]] [lindex $estimate 1]] \
  [format "%-24s %s" "worst slack reg to reg" [ps $internal]] \
  "" \
  "Slack is timed with an ideal clock and wires by fan-out, before buffering." \
  "The layout estimate adds buffers, wires and the clock tree." \
  "" \
  [format "%-12s %-14s %8s %10s %10s" part module cells area slack]]
foreach part [lsort -dictionary [dict keys $part_cells]] {
  set slack [expr {[dict exists $part_slack $part] ? [format %.1f [dict get $part_slack $part]] : "-"}]
  lappend summary [format "%-12s %-14s %8d %10.1f %10s" $part [dict get $modules $part] \
    [dict get $part_cells $part] [dict get $part_area $part] $slack]
}
lappend summary "" "Worst paths of the block, by endpoint word" {*}[worst_lines $all_paths 5]
lappend summary "" "Worst paths of the block from registers, by endpoint word" \
  {*}[worst_lines $internal_paths 5]

set channel [open $out/summary.txt w]
puts $channel [join $summary "\n"]
close $channel
puts [join $summary "\n"]

if {[llength $failures] > 0} {
  puts stderr "synth: $top failed [llength $failures] checks"
  exit 1
}
