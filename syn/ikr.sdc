# Clock and port constraints for every block of Ikaite-RC, in picoseconds

# Core clock, 400 MHz
set clock_port clk
set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# Port clock
# The neighbours' flops sit on the same clock tree, so port delays count from a virtual clock
# that layout aligns with the tree. Counted from the clock port instead, every input would
# miss hold by the insertion delay.
create_clock -name core_clock_io -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks {core_clock core_clock_io}]
set_clock_uncertainty -hold 20 [get_clocks {core_clock core_clock_io}]

# Port budgets
# Each neighbour is taken to launch and capture at flops of its own, so it keeps 30% of the
# period on either side, and the fastest neighbour path is 50 ps long.
set input_max [expr {0.3 * $clock_period}]
set input_min 50
set output_max [expr {0.3 * $clock_period}]
set output_min -50

set clock_input [get_ports $clock_port]
set data_inputs [delete_from_list [all_inputs] $clock_input]

set_input_delay -max $input_max -clock core_clock_io $data_inputs
set_input_delay -min $input_min -clock core_clock_io $data_inputs
set_output_delay -max $output_max -clock core_clock_io [all_outputs]
set_output_delay -min $output_min -clock core_clock_io [all_outputs]

# Drive, load and design rules
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
set_max_transition 250 [current_design]
set_max_fanout 24 [current_design]

# presetn
# presetn may fall and rise at any point of the period. Its only data load is the first flop of
# the register file's synchronizer, which is allowed to go metastable, so that path is not timed.
# Its clear pins on the APB handshake flops keep recovery and removal against the port delays
# above. A release off the clock cannot upset them, because their inputs equal their reset values
# until the synchronizer has seen the release.
set presetn_port [get_ports -quiet presetn]
set presetn_sync [get_cells -quiet {*u_fields_reset.chain[0]*}]
if {[llength $presetn_port] > 0 && [llength $presetn_sync] > 0} {
  set_false_path -from $presetn_port -to $presetn_sync
}
