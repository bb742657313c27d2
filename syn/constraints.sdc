set clk_period 1666

# CLOCK
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# PORT DELAYS
# The block sits beside other logic on the same clock, so every port gets
# a max delay of 30% of the period and a small min delay for hold. The min
# output delay is negative to model a 50 ps hold time at the receiver.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock core_clock -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock core_clock -min 50 $data_inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clk_period}] $data_outputs
set_output_delay -clock core_clock -min -50 $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# KILL PINS
# The kill pins are asynchronous and enter through a two-flop synchronizer,
# so the path into its first flop is false. The first flop is found as the
# load of each pin net, which keeps this independent of synthesized names.
foreach port [get_ports -quiet {kill_global_ai kill_session_ai*}] {
  set first_flop [get_pins -of_objects [get_nets [get_name $port]] -filter "direction == input"]
  set_false_path -from $port -to $first_flop
}
