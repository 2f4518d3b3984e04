# gatesyn script: synthesis and timing reports of one block, words NAME=VALUE
# top filelist sdc out libs lefs defines params threads effort memory_bits units

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: word '$word' is not NAME=VALUE"
  }
  set option($name) $value
}
foreach name {top filelist sdc out libs} {
  if {![info exists option($name)] || $option($name) eq ""} {
    error "synth.tcl: $name= is missing"
  }
}
foreach {name default} {lefs {} defines {} params {} threads 4 effort medium memory_bits 4096
    units 0} {
  if {![info exists option($name)]} {
    set option($name) $default
  }
}
set out $option(out)
file mkdir $out

# File list
# Reads -f lists, +define+ and +incdir+ words; paths count from the current folder.
proc read_file_list {path files_var defines_var includes_var} {
  upvar $files_var files $defines_var defines $includes_var includes
  set channel [open $path]
  set words {}
  foreach line [split [read $channel] \n] {
    regsub {//.*$|#.*$} $line {} line
    lappend words {*}$line
  }
  close $channel
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      read_file_list [lindex $words $index] files defines includes
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {[string match +incdir+* $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } elseif {$word ne ""} {
      lappend files $word
    }
  }
}

set files {}
set defines $option(defines)
set includes {}
read_file_list $option(filelist) files defines includes

# Libraries
# The first Liberty file sets the time unit, so the cells come before the macros.
read_liberty $option(libs)
set lefs $option(lefs)
if {[llength $lefs] > 0} {
  read_lef -tech [lindex $lefs 0]
  if {[llength $lefs] > 1} {
    read_lef -library [lrange $lefs 1 end]
  }
}

# Design
set read_options [list -top $option(top) -ignore_assertions]
foreach define $defines {
  lappend read_options -define $define
}
foreach include $includes {
  lappend read_options -include $include
}
foreach param $option(params) {
  lappend read_options -parameter $param
}
# With units=1 the units stay as modules only for the report by unit, and optimisation still
# crosses their borders.
if {$option(units)} {
  set_keep_hierarchy -all -across
}
read_rtl {*}$read_options $files
set_memory_limit $option(memory_bits)
set_thread_count $option(threads)
read_sdc $option(sdc)

# Synthesis
file mkdir $out/stages
synthesize -effort $option(effort) -stages $out/stages
# One flat module whose made-up cell names begin with their unit's path
write_netlist -flat -paths $out/$option(top).v

# Reports
# The netlist leaves fan-out buffering to layout, so the paths are timed by the layout tool.
stat -flat > $out/area.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# Summary
set channel [open $out/area.rpt]
set area_text [read $channel]
close $channel
if {![regexp {(\d+)\s+([0-9.]+)\s+cells} $area_text -> cell_count area]} {
  error "synth.tcl: no cell count in area.rpt"
}
if {![regexp {sequential elements:\s+([0-9.]+)} $area_text -> register_area]} {
  error "synth.tcl: no register area in area.rpt"
}
set macro_count 0
set macro_area 0.0
foreach line [split $area_text \n] {
  if {[regexp {^\s*(\d+)\s+([0-9.]+)\s+(fakeram\S*|fakeregfile\S*)\s*$} $line -> count cell_area]} {
    incr macro_count $count
    set macro_area [expr {$macro_area + $cell_area}]
  }
}

set channel [open $out/summary.rpt w]
puts $channel "cells $cell_count"
puts $channel "area $area"
puts $channel "register_area $register_area"
puts $channel "macros $macro_count"
puts $channel "macro_area $macro_area"
close $channel
