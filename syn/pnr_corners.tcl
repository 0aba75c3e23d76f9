# The flow's final report merges the corners into one worst figure, so each corner is
# reported here on its own, from the routed database and its extracted parasitics.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ni {SIGNAL CLOCK} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "== routing"
puts $report "unrouted nets $unrouted"
puts $report "design routed [design_is_routed]"

# each search frees the paths of the one before, so a slack is read before the next search
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # one path per group, sorted, so that the first is the worst over every clock group
    set worst [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
      -sort_by_slack]
    set slack none
    if { [llength $worst] > 0 } {
      set slack [sta::format_time [[lindex $worst 0] slack] 1]
    }
    set failing [find_timing_paths -path_delay $delay -scenes $corner -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1]
    puts $report "== $check $corner"
    puts $report "worst slack $slack"
    puts $report "failing endpoints [llength $failing]"
  }
}
close $report

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -digits 1
  report_checks -path_delay min -scenes $corner -digits 1
}
