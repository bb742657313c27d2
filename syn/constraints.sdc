set clk_period 1666

# CLOCK
create_clock -name core_clock -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# PORT DELAYS
# A unit of lpw_top takes every port delay from the budgets of the signals
# between units, and a port without an entry there stops the run. Any other
# design (lpw_top itself, or a RAM wrapper run alone) sits beside other logic
# on the same clock, so every port gets a max delay of 30% of the period and a
# small min delay for hold. The min output delay is negative to model a 50 ps
# hold time at the receiver.
source [file join [file dirname $::env(SDC_FILE)] unit_budgets.tcl]
set design $::env(DESIGN_NAME)

if {[lsearch -exact $lpw_units $design] >= 0} {
  # The neighbours of a unit are clocked by the same tree at the top, so its
  # port delays count from the clock at one of its own flops. Once the clock
  # is propagated, a port then sees the insertion delay that its flops see.
  set clock_pins {}
  foreach pin [all_registers -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  set reference_pin [get_pins [lindex [lsort $clock_pins] 0]]

  set covered [dict create]
  foreach entry [array names lpw_port_max $design,*] {
    set name [string range $entry [string length $design,] end]
    lassign $lpw_port_max($entry) direction max_delay
    set ports [get_ports -quiet $name]
    if {[llength $ports] == 0} {
      error "unit_budgets.tcl names $name, which $design does not have"
    }
    if {$direction eq "in"} {
      set_input_delay -clock core_clock -reference_pin $reference_pin -max $max_delay $ports
      set_input_delay -clock core_clock -reference_pin $reference_pin -min $lpw_port_min($entry) $ports
    } else {
      set_output_delay -clock core_clock -reference_pin $reference_pin -max $max_delay $ports
      set_output_delay -clock core_clock -reference_pin $reference_pin -min $lpw_port_min($entry) $ports
    }
    dict set covered $name 1
  }

  set missing {}
  foreach port [concat $data_inputs $data_outputs] {
    set name [get_name $port]
    if {![dict exists $covered $name] && ![dict exists $covered [regsub {\[[0-9]+\]$} $name {}]]} {
      lappend missing $name
    }
  }
  if {[llength $missing] > 0} {
    error "no budget in unit_budgets.tcl for ports of $design: [lsort -unique [regsub -all {\[[0-9]+\]} $missing {}]]"
  }
} else {
  set_input_delay -clock core_clock -max [expr {0.30 * $clk_period}] $data_inputs
  set_input_delay -clock core_clock -min 50 $data_inputs
  set_output_delay -clock core_clock -max [expr {0.30 * $clk_period}] $data_outputs
  set_output_delay -clock core_clock -min -50 $data_outputs
}

# KILL PINS
# The kill pins are asynchronous and enter through a two-flop synchronizer,
# so the path into its first flop is false. The first flop is found as the
# load of each pin net, which keeps this independent of synthesized names.
foreach port [get_ports -quiet {kill_global_ai kill_session_ai*}] {
  set first_flop [get_pins -of_objects [get_nets [get_name $port]] -filter "direction == input"]
  set_false_path -from $port -to $first_flop
}
