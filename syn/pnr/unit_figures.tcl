# Worst slack at each corner and the nets left without wires, for the report of make pnr

set figures [open $::env(REPORTS_DIR)/6_unit_figures.txt w]

foreach corner $::env(CORNERS) {
  puts $figures [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $figures [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted $unrouted"

close $figures
