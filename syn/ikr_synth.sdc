# Constraints for synthesis before placement
source [file join [file dirname [info script]] ikr.sdc]

# Reset inputs
# The resets reach every flop through one unbuffered net until placement buffers it, so
# synthesis times data pins only. The layout times the reset release with the port delays above.
set reset_inputs [get_ports -quiet {rst_n presetn}]
if {[llength $reset_inputs] > 0} {
  set_false_path -from $reset_inputs
}
