# Routed block figures at each corner, run by the flow's run target after finish
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/ikr_signoff.rpt w]

# Slack by corner, each in its own mode
foreach corner {WC BC} {
  set_mode $corner
  set_propagated_clock [all_clocks]
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1 \
        -sort_by_slack] 0]
    if {$path eq ""} {
      error "ikr_signoff: no $check path at corner $corner"
    }
    puts $report "slack $corner $check [format %.1f [get_property $path slack]]"
  }
  report_checks -scenes $corner -path_delay min_max -group_path_count 5 \
    > $::env(REPORTS_DIR)/ikr_paths_$corner.rpt

  # Design rule violations after layout repair
  puts $report "slew_violations $corner [sta::max_slew_violation_count]"
  puts $report "capacitance_violations $corner [sta::max_capacitance_violation_count]"
  puts $report "fanout_violations $corner [sta::max_fanout_violation_count]"
  report_check_types -scenes $corner -max_slew -max_capacitance -max_fanout -violators \
    > $::env(REPORTS_DIR)/ikr_rules_$corner.rpt
}

# Unrouted nets
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# Router violations
# The router writes this report even when it is clean, so a missing file is an error.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set channel [open $drc_file]
set violations 0
foreach line [split [read $channel] \n] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr violations
  }
}
close $channel
puts $report "route_violations $violations"
close $report
