# Eburonia-BC timing constraints

# Clock periods in ps (437.5 MHz core, 250 MHz ingest)
set clk_period 2285.714
set ingest_period 4000.0

create_clock -name core -period $clk_period [get_ports clk_core_i]
create_clock -name ingest -period $ingest_period [get_ports clk_ingest_i]

# The clocks are frequency-locked at 7:4 with an unknown phase. Every signal
# that crosses goes through the asynchronous FIFO or a synchronizer wrapper, so
# the two clocks are not timed against each other.
set_clock_groups -asynchronous -group [get_clocks core] -group [get_clocks ingest]

# Sort the ports by clock domain
set ingest_inputs {}
set ingest_outputs {}
set core_inputs {}
set core_outputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if { $name == "clk_core_i" || $name == "clk_ingest_i" } {
    continue
  } elseif { [string match s_axis_* $name] || $name == "rst_ingest_ni" } {
    lappend ingest_inputs $port
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  if { [string match s_axis_* [get_name $port]] } {
    lappend ingest_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# Give external logic 40% of the period on each side of every port, and
# assume no minimum delay for hold
set io_share 0.4
set_input_delay -max [expr { $io_share * $clk_period }] -clock core $core_inputs
set_input_delay -min 0 -clock core $core_inputs
set_output_delay -max [expr { $io_share * $clk_period }] -clock core $core_outputs
set_output_delay -min 0 -clock core $core_outputs
set_input_delay -max [expr { $io_share * $ingest_period }] -clock ingest $ingest_inputs
set_input_delay -min 0 -clock ingest $ingest_inputs
set_output_delay -max [expr { $io_share * $ingest_period }] -clock ingest $ingest_outputs
set_output_delay -min 0 -clock ingest $ingest_outputs

# The reset ports are asserted asynchronously and released through the reset
# synchronizer wrapper, so no path starts at them.
set_false_path -from [get_ports {rst_core_ni rst_ingest_ni}]

# The synchronized resets reach thousands of asynchronous reset pins through
# unbuffered nets until placement builds their trees. Recovery and removal are
# therefore not timed on the synthesized netlist and must be timed after
# placement.
set_false_path -to [all_registers -async_pins]
