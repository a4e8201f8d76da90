# ============================================================================
# synth.tcl
# Synthesis and timing summary of one block
# ============================================================================

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------

# gatesyn tools/synth.tcl -top T -list F.f -sdc S.sdc -out DIR -libs {..}
#   [-dont_use {..}] [-clock_gate CELL] [-reset PORT] [-threads N] [-paths N]
#   [-stages DIR]
set options [dict create \
  -top        "" \
  -list       "" \
  -sdc        "" \
  -out        "" \
  -libs       "" \
  -dont_use   "" \
  -clock_gate "" \
  -reset      "" \
  -threads    1 \
  -paths      3 \
  -stages     ""]

if {[llength $argv] % 2 != 0} {
  puts stderr "synth: options come in pairs: $argv"
  exit 2
}
foreach {name value} $argv {
  if {![dict exists $options $name]} {
    puts stderr "synth: unknown option $name"
    exit 2
  }
  dict set options $name $value
}
foreach name {-top -list -sdc -out -libs} {
  if {[dict get $options $name] eq ""} {
    puts stderr "synth: $name is missing"
    exit 2
  }
}

set top        [dict get $options -top]
set list_file  [dict get $options -list]
set sdc_file   [dict get $options -sdc]
set out_dir    [dict get $options -out]
set clock_gate [dict get $options -clock_gate]
set path_count [dict get $options -paths]

file mkdir $out_dir
set failures {}

proc fail {text} {
  global failures
  lappend failures $text
  puts stderr "synth: FAIL $text"
}

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

# The first library sets the time unit, so the cell libraries (ps) come ahead
# of the macros (ns).
foreach library [dict get $options -libs] {
  if {![file readable $library]} {
    puts stderr "synth: library $library not found"
    exit 1
  }
  read_liberty $library
}

# The platform bars every integrated clock gate. The wrapper places exactly
# one of them by hand, so that cell alone is freed again, and the checks below
# make sure that synthesis added none of its own.
if {[llength [dict get $options -dont_use]] > 0} {
  set_dont_use [dict get $options -dont_use]
}
if {$clock_gate ne ""} {
  unset_dont_use $clock_gate
}
set_thread_count [dict get $options -threads]

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

proc read_file_list {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set includes {}
  set defines {}
  set files {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
        foreach folder [split [string trimright $folders +] +] {
          lappend includes $folder
        }
      } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
        foreach name [split [string trimright $names +] +] {
          lappend defines $name
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        error "synth: $path: option $word is not understood"
      } else {
        lappend files $word
      }
    }
  }
  return [list $includes $defines $files]
}

lassign [read_file_list $list_file] includes defines sources
if {[llength $sources] == 0} {
  puts stderr "synth: $list_file names no source"
  exit 1
}

set read_options [list -top $top]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach name $defines {
  lappend read_options -define $name
}
read_rtl {*}$read_options {*}$sources

if {[dict get $options -reset] ne ""} {
  set_reset_inputs [dict get $options -reset]
}

# Registers keep their polarity so that the netlist can be proved equal to
# the RTL register by register.
set_design_rules -same_polarity

# Every module is kept, with logic optimised across its borders as in a flat
# build. Cells then carry the path of their instance (u_cam/_123_), so area
# and slack can be given for each instance of the top.
set_keep_hierarchy -all -across

read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Parts of the top
# ----------------------------------------------------------------------------

set parts [dict create]
foreach cell [get_cells -filter {is_hierarchical == true} *] {
  dict set parts [get_full_name $cell] [get_property $cell ref_name]
}

proc part_of {name} {
  global parts
  set slash [string first / $name]
  if {$slash > 0} {
    set head [string range $name 0 [expr {$slash - 1}]]
    if {[dict exists $parts $head]} {
      return $head
    }
  }
  return "(top)"
}

proc module_of {part} {
  global parts top
  if {$part eq "(top)"} {
    return $top
  }
  return [dict get $parts $part]
}

# Clock gates placed by the source, counted before synthesis. Registers have
# no library cell yet and are passed over.
set gates_placed 0
if {$clock_gate ne ""} {
  set early_registers [dict create]
  foreach cell [all_registers -cells] {
    dict set early_registers [get_full_name $cell] 1
  }
  foreach cell [get_cells -hierarchical *] {
    if {![dict exists $early_registers [get_full_name $cell]]
        && [get_property $cell ref_name] eq $clock_gate} {
      incr gates_placed
    }
  }
}

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# The stages guide the equivalence checker and leave the netlist unchanged
if {[dict get $options -stages] ne ""} {
  synthesize -stages [dict get $options -stages]
} else {
  synthesize
}

write_netlist -flat $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cell_usage.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt
report_check_types -violators > $out_dir/check_types.txt

# ----------------------------------------------------------------------------
# Netlist checks
# ----------------------------------------------------------------------------

set cells [get_cells -hierarchical *]
set registers [all_registers -cells]
set latches [all_registers -level_sensitive -cells]
set clocked [all_registers -clock [get_clocks *] -cells]

if {[llength $latches] > 0} {
  set names {}
  foreach cell [lrange $latches 0 9] {
    lappend names [get_full_name $cell]
  }
  fail "[llength $latches] latches inferred: $names"
}

if {[llength $clocked] != [llength $registers]} {
  fail "[expr {[llength $registers] - [llength $clocked]}] registers are reached by no clock"
}

set gates_kept 0
set barred {}
set macros 0
set macro_cells {}
foreach cell $cells {
  set reference [get_property $cell ref_name]
  if {$reference eq $clock_gate} {
    incr gates_kept
  }
  if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
    incr macros
    lappend macro_cells $cell
  }
  set library_cell [get_property $cell liberty_cell]
  if {$library_cell ne "" && [get_property $library_cell dont_use]} {
    lappend barred "[get_full_name $cell] ($reference)"
  }
}
if {$clock_gate ne "" && $gates_kept != $gates_placed} {
  fail "$gates_placed clock gates placed in the RTL, $gates_kept in the netlist"
}
if {[llength $barred] > 0} {
  fail "[llength $barred] barred cells in the netlist: [lrange $barred 0 9]"
}

# ----------------------------------------------------------------------------
# Endpoints by part
# ----------------------------------------------------------------------------

# Register and pin tags are dropped from reported names, so that a path reads
# as register to register (entry_q[3][12] for entry_q[3][12]$_DFFE_PP_/D).
proc plain_name {name} {
  regsub {\$_[A-Za-z0-9_]*_(/[A-Za-z0-9_]+)?$} $name {} name
  return $name
}

# Bits, entries and generate indexes of one register share a word
# (g_row[*].row_q[*]), which is reported by its worst bit.
proc word_name {name} {
  regsub -all {\[[0-9]+\]} [plain_name $name] {[*]} name
  return $name
}

# One line per endpoint, worst first; the bound leaves room for every
# endpoint of the largest block.
report_checks -path_count 1000000 -format end > $out_dir/endpoints.txt

set channel [open $out_dir/endpoints.txt r]
set endpoint_lines [split [read $channel] "\n"]
close $channel

set port_names [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  dict set port_names [get_full_name $port] 1
}

proc kind_of {start endpoint} {
  global port_names
  set from [expr {[dict exists $port_names $start] ? "in" : "reg"}]
  set to [expr {[dict exists $port_names $endpoint] ? "out" : "reg"}]
  return "$from-$to"
}

# Each endpoint word keeps its worst bit: slack, startpoint, endpoint, kind
# and the number of its timed bits.
proc add_path {words key path} {
  if {![dict exists $words {*}$key]} {
    return [concat $path 1]
  }
  set entry [dict get $words {*}$key]
  set bits [expr {[lindex $entry 4] + 1}]
  if {[lindex $path 0] < [lindex $entry 0]} {
    return [concat $path $bits]
  }
  return [lreplace $entry 4 4 $bits]
}

set worst_by_part [dict create]
set words_by_part [dict create]
set block_words [dict create]
set timed 0
foreach line $endpoint_lines {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack start]} {
    continue
  }
  incr timed
  set part [part_of $endpoint]
  set word [word_name $endpoint]
  set kind [kind_of $start $endpoint]
  if {![dict exists $worst_by_part $part] || $slack < [dict get $worst_by_part $part]} {
    dict set worst_by_part $part $slack
  }
  set path [list $slack [plain_name $start] [plain_name $endpoint] $kind]
  dict set words_by_part $part $word [add_path $words_by_part [list $part $word] $path]
  dict set block_words $word [add_path $block_words [list $word] $path]
}
if {$timed == 0} {
  fail "no timed endpoint in the timing report"
}

# The worst path of an endpoint often starts at a port, whose delay is only a
# budget, so paths from registers and macros are timed once more on their own.
set internal_starts [all_registers -clock_pins]
foreach cell $macro_cells {
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin is_register_clock]} {
      lappend internal_starts $pin
    }
  }
}

set internal_words [dict create]
set worst_internal ""
if {[llength $internal_starts] > 0} {
  report_checks -from $internal_starts -path_count 1000000 -format end > $out_dir/internal.txt
  set channel [open $out_dir/internal.txt r]
  foreach line [split [read $channel] "\n"] {
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack start]} {
      continue
    }
    if {[kind_of $start $endpoint] ne "reg-reg"} {
      continue
    }
    if {$worst_internal eq "" || $slack < $worst_internal} {
      set worst_internal $slack
    }
    set word [word_name $endpoint]
    set path [list $slack [plain_name $start] [plain_name $endpoint] reg-reg]
    dict set internal_words $word [add_path $internal_words [list $word] $path]
  }
  close $channel
}

# ----------------------------------------------------------------------------
# Area by part
# ----------------------------------------------------------------------------

set area_by_part [dict create]
set count_by_part [dict create]
set total_area 0.0
foreach cell $cells {
  set part [part_of [get_full_name $cell]]
  set area [get_property $cell area]
  if {$area eq ""} {
    set area 0.0
  }
  dict incr count_by_part $part
  if {![dict exists $area_by_part $part]} {
    dict set area_by_part $part 0.0
  }
  dict set area_by_part $part [expr {[dict get $area_by_part $part] + $area}]
  set total_area [expr {$total_area + $area}]
}

# ----------------------------------------------------------------------------
# Layout estimate
# ----------------------------------------------------------------------------

set channel [open $out_dir/estimate.txt r]
set estimate_slack ""
set estimate_path ""
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+):.* slack (\S+)$} $line -> start endpoint slack]} {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
      set estimate_path "[plain_name $start] -> [plain_name $endpoint]"
    }
  }
}
close $channel

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

set worst_slack [worst_slack]
set summary {}

proc line {args} {
  global summary
  lappend summary [join $args ""]
}

line "Synthesis of $top"
line ""
line [format "%-24s %s" "file list" $list_file]
line [format "%-24s %s" "constraints" $sdc_file]
line [format "%-24s %d" "cells" [llength $cells]]
line [format "%-24s %d" "registers" [llength $registers]]
line [format "%-24s %d" "latches" [llength $latches]]
line [format "%-24s %d" "macros" $macros]
line [format "%-24s %d of %d kept" "clock gates" $gates_kept $gates_placed]
line [format "%-24s %.1f um2" "area" $total_area]
if {$worst_slack >= 1e29} {
  fail "no path is timed"
  line [format "%-24s %s" "worst slack" "none"]
} else {
  line [format "%-24s %.1f ps" "worst slack" $worst_slack]
}
line [format "%-24s %.1f ps" "worst negative slack" [expr {min(0.0, $worst_slack)}]]
if {$estimate_slack ne ""} {
  line [format "%-24s %.1f ps (%s)" "layout estimate slack" $estimate_slack $estimate_path]
} else {
  line [format "%-24s %s" "layout estimate slack" "none"]
}
if {$worst_internal ne ""} {
  line [format "%-24s %.1f ps" "worst slack reg to reg" $worst_internal]
} else {
  line [format "%-24s %s" "worst slack reg to reg" "none"]
}
line ""
line "Slack is timed on the netlist with an ideal clock and wires by fan-out,"
line "before any buffering. The layout estimate adds buffers, wires and clock tree."
line ""

# Parts, largest first. The logic of the top itself and its output ports are
# the part (top).
set part_names [lsort -command {apply {{a b} {
  global area_by_part
  expr {[dict get $area_by_part $b] > [dict get $area_by_part $a] ? 1 : -1}
}}} [dict keys $area_by_part]]

line [format "%-28s %-24s %8s %10s %10s" "part" "module" "cells" "area" "slack"]
foreach part $part_names {
  set module [module_of $part]
  set wns "-"
  if {[dict exists $worst_by_part $part]} {
    set wns [format "%.1f" [dict get $worst_by_part $part]]
  }
  line [format "%-28s %-24s %8d %10.1f %10s" $part $module \
    [dict get $count_by_part $part] [dict get $area_by_part $part] $wns]
}
line ""

proc path_lines {entries count} {
  line [format "    %10s  %-7s  %-48s %s" "slack" "kind" "endpoint" "startpoint"]
  foreach entry [lrange [lsort -real -index 0 $entries] 0 [expr {$count - 1}]] {
    lassign $entry slack start endpoint kind bits
    set label $endpoint
    if {$bits > 1} {
      append label " (+[expr {$bits - 1}] more)"
    }
    line [format "    %10.1f  %-7s  %-48s %s" $slack $kind $label $start]
  }
}

line "Worst paths of the block, by endpoint word"
line ""
path_lines [dict values $block_words] $path_count
line ""
line "Worst paths of the block from registers to registers, by endpoint word"
line ""
path_lines [dict values $internal_words] $path_count
line ""
line "Worst paths of each part, by endpoint word"
foreach part $part_names {
  if {![dict exists $words_by_part $part]} {
    continue
  }
  line ""
  line "  part $part"
  path_lines [dict values [dict get $words_by_part $part]] $path_count
}

set channel [open $out_dir/summary.txt w]
puts $channel [join $summary "\n"]
close $channel
puts [join $summary "\n"]

if {[llength $failures] > 0} {
  puts stderr "synth: $top failed [llength $failures] checks"
  exit 1
}
