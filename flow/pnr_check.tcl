# Sign-off gate of a finished layout (make pnr runs it after the stock flow's
# finish step): worst setup and hold slack per corner with the extracted
# parasitics, unrouted nets on the final database, the detailed router's
# final violation count, and the cell figures. A figure that cannot be found
# fails like a bad one; exits non-zero on any failure.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set failed 0
proc verdict {line ok} {
  global failed
  if {!$ok} { set failed 1 }
  puts "pnr: $line: [expr {$ok ? "PASS" : "FAIL"}]"
}
proc file_text {path} {
  if {[catch {open $path} chan]} { return "" }
  set text [read $chan]
  close $chan
  return $text
}

foreach corner {WC BC} {
  foreach {delay check} {max setup min hold} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 -sort_by_slack]
    set slack ""
    if {[llength $paths] > 0} { set slack [get_property [lindex $paths 0] slack] }
    if {[string is double -strict $slack]} {
      set endpoint [get_full_name [get_property [lindex $paths 0] endpoint]]
      verdict [format "%s %s worst %+.2f ps at %s" $corner $check $slack $endpoint] [expr {$slack >= 0}]
    } else {
      verdict "$corner $check worst slack not found (no constrained path)" 0
    }
  }
}

# A signal net with two or more pins and no wire is unrouted.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr nets
  if {[$net getWire] == "NULL"} { incr unrouted }
}
verdict "unrouted nets $unrouted of $nets" [expr {$nets > 0 && $unrouted == 0}]

# The detailed router logs the count after each iteration; the last is final.
set counts [regexp -all -inline {Number of violations = (\d+)} [file_text $::env(LOG_DIR)/5_2_route.log]]
if {[llength $counts] > 0} {
  set drc [lindex $counts end]
  verdict "router DRC violations $drc (5_2_route.log)" [expr {$drc == 0}]
} else {
  verdict "router DRC violations not found in 5_2_route.log" 0
}

# Yosys's statistics after synthesis; fillers are left out of the final count.
set stat [file_text $::env(REPORTS_DIR)/synth_stat.txt]
if {[regexp -line {^\s*(\d+)\s+([0-9.]+)\s+cells$} $stat -> cells area]} {
  puts [format "pnr: synthesis %d cells, %.1f um^2" $cells $area]
} else {
  verdict "synthesis cell count not found in synth_stat.txt" 0
}
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} { continue }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts [format "pnr: placed and routed %d cells (fillers left out), %.1f um^2, %.0f%% of the core" \
  $cells $area [expr {100.0 * $area / $core_area}]]

puts "pnr: [expr {$failed ? "FAIL" : "PASS"}] $::env(DESIGN_NAME)"
exit $failed
