# Slow-corner timing of a synthesized netlist, with the fan-out buffers that placement adds
# Reads IKR_TOP, IKR_NETLIST, IKR_SDC, IKR_LIBS, IKR_LEFS and IKR_OUT from the environment.

set out $::env(IKR_OUT)
set unit_depth 2
set unit_endpoints 20

# Design
set lefs $::env(IKR_LEFS)
read_lef [lindex $lefs 0]
foreach lef [lrange $lefs 1 end] {
  read_lef $lef
}
foreach lib $::env(IKR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(IKR_NETLIST)
link_design $::env(IKR_TOP)
read_sdc $::env(IKR_SDC)

# Fan-out buffers
# Placement buffers every net over the fan-out and slew limits first, so timing without them
# would show nets that layout never leaves as they are.
repair_design

# Whole-block figures
set worst_setup [sta::worst_slack -max]
set negative_total [sta::total_negative_slack -max]
report_checks -path_delay max -group_path_count 20 > $out/paths.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt

# Unit of an endpoint
# The unit is the instance path down to the second u_ instance, such as
# g_port[0].u_port.u_replay_engine, or the top for ports and top-level registers.
proc unit_of {name depth} {
  set parts [split $name ./]
  set last -1
  set level 0
  for {set index 0} {$index < [llength $parts] - 1} {incr index} {
    if {[string match u_* [lindex $parts $index]]} {
      set last $index
      incr level
      if {$level == $depth} {
        break
      }
    }
  }
  if {$last < 0} {
    return "(top)"
  }
  return [join [lrange $parts 0 $last] .]
}

# Logic levels of a path
proc levels_of {path} {
  set levels 0
  foreach point [lrange [get_property $path points] 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  return $levels
}

# Endpoints by unit
set paths [find_timing_paths -path_delay max -group_path_count 10000000 -endpoint_path_count 1 \
    -sort_by_slack]
if {[llength $paths] == 0} {
  error "ikr_synth_timing: no timed endpoint"
}
array set unit_paths {}
foreach path $paths {
  set endpoint [get_full_name [get_property $path endpoint]]
  lappend unit_paths([unit_of $endpoint $unit_depth]) $path
}

set channel [open $out/units.rpt w]
puts $channel [format "%-48s %10s %8s %12s %9s" unit worst failing total endpoints]
foreach unit [lsort [array names unit_paths]] {
  set worst [get_property [lindex $unit_paths($unit) 0] slack]
  set failing 0
  set unit_total 0.0
  foreach path $unit_paths($unit) {
    set slack [get_property $path slack]
    if {$slack < 0} {
      incr failing
      set unit_total [expr {$unit_total + $slack}]
    }
  }
  puts $channel [format "%-48s %10.1f %8d %12.1f %9d" $unit $worst $failing $unit_total \
      [llength $unit_paths($unit)]]
}
puts $channel ""

foreach unit [lsort [array names unit_paths]] {
  puts $channel "Worst endpoints of $unit"
  puts $channel [format "  %10s %6s  %s" slack levels "endpoint <- startpoint"]
  foreach path [lrange $unit_paths($unit) 0 [expr {$unit_endpoints - 1}]] {
    puts $channel [format "  %10.1f %6d  %s <- %s" [get_property $path slack] [levels_of $path] \
        [get_full_name [get_property $path endpoint]] \
        [get_full_name [get_property $path startpoint]]]
  }
  puts $channel ""
}
close $channel

# Worst path of each unit in full
file delete $out/unit_paths.rpt
foreach unit [lsort [array names unit_paths]] {
  set endpoint [get_property [lindex $unit_paths($unit) 0] endpoint]
  report_checks -path_delay max -to $endpoint >> $out/unit_paths.rpt
}

# Paths that set the clock before
# Worst endpoint of each group, matched on its full name
set watched {
  unpacker_start_loop {u_unpacker\.(base|shift)\[?}
  posted_counts {u_tx\.p_entered_}
  stamped_header_queues {u_tx\.u_(np|cpl)_headers\.}
}
set channel [open $out/watched.rpt w]
foreach {label pattern} $watched {
  set found 0
  foreach path $paths {
    set endpoint [get_full_name [get_property $path endpoint]]
    if {[regexp $pattern $endpoint]} {
      puts $channel [format "%-22s %10.1f  %s <- %s" $label [get_property $path slack] $endpoint \
          [get_full_name [get_property $path startpoint]]]
      set found 1
      break
    }
  }
  if {!$found} {
    puts $channel [format "%-22s %10s" $label "no endpoint"]
  }
}
close $channel

# Clock gates
# The enable of each integrated clock gate is checked against the rising clock at the cell,
# for setup and for hold, with the clocks still ideal.
set gate_cells [get_cells -hierarchical -filter "ref_name =~ ICG*" *]
set gate_setup ""
set gate_hold ""
file delete $out/clock_gates.rpt
foreach cell $gate_cells {
  set enable_pin [get_pins [get_full_name $cell]/ENA]
  foreach {delay name} {max gate_setup min gate_hold} {
    set gate_paths [find_timing_paths -path_delay $delay -to $enable_pin]
    if {[llength $gate_paths] == 0} {
      error "ikr_synth_timing: clock gate [get_full_name $cell] has no timed enable"
    }
    set slack [get_property [lindex $gate_paths 0] slack]
    if {[set $name] eq "" || $slack < [set $name]} {
      set $name $slack
    }
    report_checks -path_delay $delay -to $enable_pin >> $out/clock_gates.rpt
  }
}

set channel [open $out/timing.rpt w]
puts $channel "worst_setup_slack [format %.1f $worst_setup]"
puts $channel "total_negative_slack [format %.1f $negative_total]"
puts $channel "endpoints [llength $paths]"
puts $channel "clock_gates [llength $gate_cells]"
if {[llength $gate_cells] > 0} {
  puts $channel "clock_gate_setup_slack [format %.1f $gate_setup]"
  puts $channel "clock_gate_hold_slack [format %.1f $gate_hold]"
}
close $channel
