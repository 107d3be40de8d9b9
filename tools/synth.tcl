# Synthesis of the whole design and its short report, run by tools/flow.mk from the repository root

proc fail {message} {
  puts stderr "synth: $message"
  exit 1
}

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    fail "setting $name is empty"
  }
  return [string trim $::env($name)]
}

proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

proc write_text {path text} {
  set channel [open $path w]
  puts -nonewline $channel $text
  close $channel
}

# Settings

if {[llength $argv] != 1} {
  fail "usage: gatesyn tools/synth.tcl OUT_DIR"
}
set out_dir [lindex $argv 0]
file mkdir $out_dir

set top [setting SYNTH_TOP]
set filelist [setting SYNTH_FILELIST]
set sdc [setting SYNTH_SDC]
set reset [setting SYNTH_RESET]
set threads [setting SYNTH_THREADS]
set seed [setting SYNTH_SEED]
set liberty [setting SYNTH_LIBERTY]
set macro_liberty [setting SYNTH_MACRO_LIBERTY]
set lef [setting SYNTH_LEF]
set wire_rc [setting SYNTH_WIRE_RC]
set dont_use [setting SYNTH_DONT_USE]
set units [setting SYNTH_UNITS]
set common_dir [setting SYNTH_COMMON_DIR]
set effort [setting SYNTH_EFFORT]
set defines [expr {[info exists env(SYNTH_DEFINES)] ? $env(SYNTH_DEFINES) : ""}]

foreach {name value} [list SYNTH_THREADS $threads SYNTH_SEED $seed] {
  if {![string is digit -strict $value]} {
    fail "setting $name is no whole number ($value)"
  }
}

foreach path [concat $filelist $sdc $liberty $macro_liberty $lef $wire_rc] {
  if {![file readable $path]} {
    fail "cannot read $path"
  }
}

# Sources, one file a line and no options
set sources {}
foreach line [split [read_text $filelist] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    fail "$filelist: options are not supported ($line)"
  }
  if {![file readable $line]} {
    fail "$filelist: cannot read $line"
  }
  lappend sources $line
}

# Module hierarchy from the sources, for the report groups. A generate block is no
# instance, so a path step that names none stays in the module it is in.
proc skip_parameters {text position} {
  if {![regexp -start $position -indices {\A\s*#\s*\(} $text match]} {
    return $position
  }
  set depth 0
  set length [string length $text]
  for {set index [lindex $match 1]} {$index < $length} {incr index} {
    set character [string index $text $index]
    if {$character eq "("} {
      incr depth
    } elseif {$character eq ")"} {
      incr depth -1
      if {$depth == 0} {
        return [expr {$index + 1}]
      }
    }
  }
  return $length
}

set module_file [dict create]
set module_body [dict create]
foreach source $sources {
  set text [read_text $source]
  regsub -all {//[^\n]*} $text "" text
  regsub -all {/\*.*?\*/} $text "" text
  set heads [regexp -all -inline -indices {\mmodule\s+(\w+)} $text]
  foreach {head name_range} $heads {
    set name [string range $text {*}$name_range]
    set end [string first endmodule $text [lindex $name_range 1]]
    dict set module_file $name $source
    dict set module_body $name [string range $text [expr {[lindex $name_range 1] + 1}] $end]
  }
}
set children [dict create]
dict for {name body} $module_body {
  dict set children $name [dict create]
  foreach child [dict keys $module_file] {
    foreach range [regexp -all -inline -indices "\\m$child\\M" $body] {
      set position [skip_parameters $body [expr {[lindex $range 1] + 1}]]
      if {[regexp -start $position {\A\s*(\w+)\s*\(} $body -> instance] &&
          ![dict exists $children $name $instance]} {
        dict set children $name $instance $child
      }
    }
  }
}
if {![dict exists $module_file $top]} {
  fail "no module $top in $filelist"
}

proc unit_of_module {module} {
  global module_file common_dir units top
  set source [dict get $module_file $module]
  if {[string match "[string trimright $common_dir /]/*" $source]} {
    return common
  }
  foreach pattern $units {
    if {[string match $pattern $module]} {
      return $pattern
    }
  }
  if {$module eq $top} {
    return $top
  }
  return "other ($module)"
}

# Module that holds a register, pin or macro. Kept modules are joined by a slash and
# flattened levels by a dot, and the last slash of a pin comes before its pin name.
proc module_of_path {name} {
  global children top
  if {[string match */* $name]} {
    regsub {/[^/]*$} $name "" name
  }
  set module $top
  foreach step [lrange [split $name /.] 0 end-1] {
    regsub {\[.*$} $step "" step
    if {[dict exists $children $module $step]} {
      set module [dict get $children $module $step]
    }
  }
  return $module
}

# Source module of a module of the netlist, which may carry a hash of its parameters
# (gi_fifo__4c4dfd04) and a number for each place it was built in (gi_fifo__4c4dfd04$3)
proc source_module {name} {
  global module_file
  regsub {\$.*$} $name "" base
  regsub {__[0-9a-f]+$} $base "" base
  if {![dict exists $module_file $base]} {
    fail "cell_usage.txt: module $name has no source module"
  }
  return $base
}

# Every unit must name a module of the design, so a renamed unit does not drop out unseen
foreach pattern $units {
  set found 0
  dict for {module source} $module_file {
    if {[string match $pattern $module]} {
      set found 1
    }
  }
  if {!$found} {
    fail "unit $pattern matches no module"
  }
}

# Synthesis

read_liberty $liberty
read_liberty $macro_liberty
read_lef $lef
flow_source $wire_rc
set_dont_use $dont_use
set_thread_count $threads
set_reset_inputs $reset
set_design_rules -same_polarity

# Every module keeps its cells apart for the figures per unit, while logic is still
# optimised across the module borders
set_keep_hierarchy -all -across

set read_options [list -top $top]
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options $sources
read_sdc $sdc

synthesize -effort $effort -seed $seed
write_netlist $out_dir/$top.v

# Raw reports

report_results > $out_dir/results.txt
report_estimate > $out_dir/estimate.txt
report_cell_usage > $out_dir/cell_usage.txt
report_checks -path_count 10000000 -format end > $out_dir/endpoints.txt

# Summary figures

set results [read_text $out_dir/results.txt]
foreach {key pattern} {
  cells {\ncells\s+(\d+)}
  registers {\nregisters\s+(\d+)}
  area {\narea\s+([0-9.]+)}
  worst {\nworst slack\s+(-?[0-9.]+)}
} {
  if {![regexp $pattern "\n$results" -> value]} {
    fail "no $key in results.txt"
  }
  set figure($key) $value
}

set estimate_slack ""
foreach {whole slack} [regexp -all -inline {\nPath from [^\n]*, slack (-?[0-9.]+)} "\n[read_text $out_dir/estimate.txt]"] {
  if {$estimate_slack eq "" || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
if {$estimate_slack eq ""} {
  fail "no path in estimate.txt"
}

# Cell counts by module: cells and area of the module itself, the count of each library
# cell, and the modules placed in it. The section "design hierarchy" holds the whole design.
set usage [dict create]
set section ""
set in_submodules 0
foreach line [split [read_text $out_dir/cell_usage.txt] "\n"] {
  if {[regexp {^=== (.+) ===$} $line -> section]} {
    dict set usage $section [dict create cells "" area "" kinds {} children {}]
    set in_submodules 0
  } elseif {$section eq "" || [string trim $line] eq ""} {
    continue
  } elseif {[regexp {^\s*(\d+)\s+([0-9.]+)\s+cells$} $line -> count area]} {
    dict set usage $section cells $count
    dict set usage $section area $area
  } elseif {[regexp {^\s*\d+\s+-\s+submodules$} $line]} {
    set in_submodules 1
  } elseif {$in_submodules && [regexp {^\s*(\d+)\s+-\s+(\S+)$} $line -> count child]} {
    dict set usage $section children $child $count
  } elseif {[regexp {^\s*(\d+)\s+([0-9.]+)\s+(\S+)$} $line -> count area kind]} {
    dict set usage $section kinds $kind $count
  } elseif {[regexp {^\s*\d+\s+-\s+ports?( bits)?$} $line] || [regexp {^\s*Chip area|^\s*of which} $line]} {
    continue
  } else {
    fail "cell_usage.txt: cannot read \"[string trim $line]\""
  }
}
# A design without kept modules below its top has no section of the whole design
if {![dict exists $usage "design hierarchy"] && [dict exists $usage $top] &&
    [dict size [dict get $usage $top children]] == 0} {
  dict set usage "design hierarchy" [dict get $usage $top]
}
foreach section [list $top "design hierarchy"] {
  if {![dict exists $usage $section] || [dict get $usage $section cells] eq ""} {
    fail "cell_usage.txt: no cells of $section"
  }
}

# Macros are the cells of the macro Liberty files, one cell a file
set macro_names [lmap path $macro_liberty {file rootname [file rootname [file tail $path]]}]
set macro_count 0
set macro_kinds {}
dict for {kind count} [dict get $usage "design hierarchy" kinds] {
  if {[lsearch -exact $macro_names $kind] >= 0} {
    incr macro_count $count
    lappend macro_kinds "$kind x$count"
  }
}

# Register cells, without the macros, which count as registers in timing
set register_kinds [dict create]
foreach cell [all_registers -cells] {
  set kind [get_property $cell ref_name]
  if {[lsearch -exact $macro_names $kind] < 0} {
    dict set register_kinds $kind 1
  }
}

# Figures of one module without the modules placed in it
proc module_figures {module} {
  global usage register_kinds macro_names
  if {![dict exists $usage $module]} {
    fail "cell_usage.txt: no section for module $module"
  }
  set registers 0
  set macros [dict create]
  set counted 0
  dict for {kind count} [dict get $usage $module kinds] {
    incr counted $count
    if {[dict exists $register_kinds $kind]} {
      incr registers $count
    }
    if {[lsearch -exact $macro_names $kind] >= 0} {
      dict incr macros $kind $count
    }
  }
  set cells [dict get $usage $module cells]
  if {$cells eq ""} {
    set cells 0
    set area 0.0
  } else {
    set area [dict get $usage $module area]
  }
  if {$counted != $cells} {
    fail "cell_usage.txt: module $module has $cells cells but $counted by kind"
  }
  return [list $cells $registers $area $macros]
}

# Walk the hierarchy from the top with the number of places of each module. A module of
# common counts in common, and once more under the unit whose module holds it.
set unit_figures [dict create]
set holder_figures [dict create]
proc add_figures {table key count figures} {
  upvar $table sums
  lassign $figures cells registers area macros
  if {![dict exists $sums $key]} {
    dict set sums $key [list 0 0 0.0 [dict create]]
  }
  lassign [dict get $sums $key] sum_cells sum_registers sum_area sum_macros
  dict for {kind number} $macros {
    dict incr sum_macros $kind [expr {$count * $number}]
  }
  dict set sums $key [list [expr {$sum_cells + $count * $cells}] [expr {$sum_registers + $count * $registers}] \
    [expr {$sum_area + $count * $area}] $sum_macros]
}

set pending [list [list $top 1 $top]]
set module_places 0
while {[llength $pending] > 0} {
  set pending [lassign $pending item]
  lassign $item module count holder
  incr module_places $count
  set unit [unit_of_module [source_module $module]]
  set figures [module_figures $module]
  add_figures unit_figures $unit $count $figures
  if {$unit eq "common"} {
    add_figures holder_figures $holder $count $figures
  } else {
    set holder $unit
  }
  dict for {child number} [dict get $usage $module children] {
    lappend pending [list $child [expr {$count * $number}] $holder]
  }
}

# The units must add up to the whole design
set sum_cells 0
set sum_registers 0
set sum_area 0.0
set sum_macros 0
set total_macros [dict create]
dict for {unit value} $unit_figures {
  lassign $value cells registers area macros
  incr sum_cells $cells
  incr sum_registers $registers
  set sum_area [expr {$sum_area + $area}]
  dict for {kind number} $macros {
    incr sum_macros $number
    dict incr total_macros $kind $number
  }
}
if {$sum_cells != $figure(cells) || $sum_registers != $figure(registers) || $sum_macros != $macro_count ||
    abs($sum_area - $figure(area)) > 0.5} {
  fail "units give $sum_cells cells, $sum_registers registers, $sum_macros macros and [format %.1f $sum_area] um2,\
    the design $figure(cells), $figure(registers), $macro_count and $figure(area)"
}

proc macro_text {macros} {
  set parts {}
  foreach kind [lsort [dict keys $macros]] {
    lappend parts "$kind x[dict get $macros $kind]"
  }
  return [join $parts ", "]
}

proc figure_row {name value} {
  lassign $value cells registers area macros
  set count 0
  foreach number [dict values $macros] {
    incr count $number
  }
  return [string trimright [format "  %-16s %9d %9d %10.1f %6d  %s" $name $cells $registers $area $count \
    [macro_text $macros]]]
}

# Worst end point of every group
set worst_end [dict create]
set end_count 0
foreach line [split [read_text $out_dir/endpoints.txt] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> end slack]} {
    continue
  }
  incr end_count
  set group [unit_of_module [module_of_path $end]]
  if {![dict exists $worst_end $group] || $slack < [lindex [dict get $worst_end $group] 1]} {
    dict set worst_end $group [list $end $slack]
  }
}
if {$end_count == 0} {
  fail "no end point in endpoints.txt"
}

# Register, macro or port of a pin, without the pin and the register's cell kind
proc cell_name {pin} {
  regsub {/[^/]*$} $pin "" cell
  regsub {\$_\w+_$} $cell "" cell
  return $cell
}

# Start point, slack and logic depth of one end point's worst path
proc path_of {end file} {
  if {[string match */* $end]} {
    set object [get_pins $end]
  } else {
    set object [get_ports $end]
  }
  if {[llength $object] != 1} {
    fail "cannot find $end"
  }
  report_checks -to $object > $file
  set text [read_text $file]
  if {![regexp {Startpoint ([^,\s]+)} $text -> start]} {
    fail "no start point in $file"
  }
  if {![regexp {\n\s*(-?[0-9.]+)\s+slack} $text -> slack]} {
    fail "no slack in $file"
  }
  set depth 0
  foreach line [split $text "\n"] {
    if {[regexp {\s(\S+) -> \S+ \(} $line -> from_pin] && $from_pin ne $start} {
      incr depth
    }
  }
  return [list [cell_name $start] $slack $depth]
}

file mkdir $out_dir/paths
set groups [concat $units common $top]
dict for {group value} $worst_end {
  if {[lsearch -exact $groups $group] < 0} {
    lappend groups $group
  }
}
set unit_rows {}
foreach group $groups {
  if {![dict exists $worst_end $group]} {
    lappend unit_rows [list $group - - - "no timed end point"]
    continue
  }
  set end [lindex [dict get $worst_end $group] 0]
  regsub -all {[^A-Za-z0-9_]+} $group "_" file_name
  lassign [path_of $end $out_dir/paths/[string trim $file_name _].txt] start slack depth
  lappend unit_rows [list $group [format %.1f $slack] $depth $start [cell_name $end]]
}

# Paths from input ports to output ports, as pairs of bits, grouped by bus
set io_pairs 0
set io_buses [dict create]
set io_lines {}
foreach output [all_outputs] {
  set output_name [get_full_name $output]
  regsub {\[\d+\]$} $output_name "" output_bus
  foreach start [get_fanin -to $output -startpoints_only] {
    if {![get_property $start is_port]} {
      continue
    }
    incr io_pairs
    set input_name [get_full_name $start]
    regsub {\[\d+\]$} $input_name "" input_bus
    dict incr io_buses "$output_bus <- $input_bus"
    lappend io_lines "$output_name <- $input_name"
  }
}
write_text $out_dir/io_paths.txt [join [concat $io_lines {""}] \n]

# Report

set clock [lindex [all_clocks] 0]
set lines {}
lappend lines "Synthesis of $top for ASAP7, slow corner, clock [get_full_name $clock] of [get_property $clock period] ps"
lappend lines "Run with seed $seed, $threads thread[expr {$threads == 1 ? "" : "s"}], effort $effort"
lappend lines ""
lappend lines "Worst setup slack"
lappend lines [format "  %-36s %10.1f ps" "netlist timing, ideal clock" $figure(worst)]
lappend lines [format "  %-36s %10.1f ps" "estimate with clock tree and wires" $estimate_slack]
lappend lines ""
lappend lines "Cells and area"
lappend lines [format "  %-36s %10d" "cells" $figure(cells)]
lappend lines [format "  %-36s %10d" "registers" $figure(registers)]
lappend lines [format "  %-36s %10.1f um2" "area" $figure(area)]
lappend lines [string trimright [format "  %-36s %10d %s" "RAM macros" $macro_count [join $macro_kinds ", "]]]
lappend lines ""
lappend lines "Cells, registers and area per unit ($module_places module places)"
set table_head [format "  %-16s %9s %9s %10s %6s  %s" unit cells registers "area um2" macros kinds]
lappend lines $table_head
set unit_order [concat $units common $top]
foreach unit [lsort [dict keys $unit_figures]] {
  if {[lsearch -exact $unit_order $unit] < 0} {
    lappend unit_order $unit
  }
}
foreach unit $unit_order {
  if {[dict exists $unit_figures $unit]} {
    lappend lines [figure_row $unit [dict get $unit_figures $unit]]
  } else {
    lappend lines [figure_row $unit [list 0 0 0.0 {}]]
  }
}
lappend lines [figure_row total [list $sum_cells $sum_registers $sum_area $total_macros]]
lappend lines ""
lappend lines "Common modules by the unit that holds them"
lappend lines $table_head
foreach unit [concat $units $top] {
  if {[dict exists $holder_figures $unit]} {
    lappend lines [figure_row $unit [dict get $holder_figures $unit]]
  }
}
lappend lines ""
lappend lines "Worst path per unit (end points: $end_count)"
lappend lines [format "  %-12s %9s %6s  %s" unit "slack ps" depth "start -> end"]
foreach row $unit_rows {
  lassign $row group slack depth start end
  if {$slack eq "-"} {
    lappend lines [format "  %-12s %9s %6s  %s" $group - - $end]
  } else {
    lappend lines [format "  %-12s %9s %6s  %s -> %s" $group $slack $depth $start $end]
  }
}
lappend lines ""
lappend lines "Input to output paths: $io_pairs"
dict for {pair count} $io_buses {
  lappend lines "  $pair ($count bit pairs)"
}
lappend lines ""
lappend lines "Raw reports are beside this file, the full worst path of each unit is in paths/, and"
lappend lines "every input to output pair of bits in io_paths.txt."
write_text $out_dir/report.txt "[join $lines \n]\n"

if {$io_pairs > 0} {
  puts stderr "synth: $io_pairs paths from input ports to output ports"
  exit 1
}
exit 0
