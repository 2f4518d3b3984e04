# Timing mode and scene of each corner, sourced by the flow's design load after the constraints

# The port clock follows the clock tree, and the tree's insertion delay differs by corner, so
# each corner gets a mode of its own in which the port clock takes that corner's latency. In one
# shared mode, hold on every port path would be timed against the soonest arrival of either corner.
if {![info exists sdc_file]} {
  error "ikr_scenes.tcl: sourced outside the design load, no constraints file"
}
set ikr_constraints [file join $::env(RESULTS_DIR) $sdc_file]
set ikr_corners {WC BC}

foreach lib $::env(BC_LIB_FILES) {
  if {$lib ni $::env(WC_LIB_FILES)} {
    read_liberty $lib
  }
}
set_mode [lindex $ikr_corners 0]
read_sdc $ikr_constraints
foreach corner [lrange $ikr_corners 1 end] {
  read_sdc -mode $corner $ikr_constraints
}
foreach corner $ikr_corners {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
set_mode [lindex $ikr_corners 0]

# The flow's reports name a scene for each corner in CORNERS, which stays unset while the
# libraries are read.
set ::env(CORNERS) $ikr_corners

# Layer RC of the platform, for every scene
source $::env(PLATFORM_DIR)/setRC.tcl
