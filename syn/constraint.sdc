# Eburonia-BC timing constraints

# Clock periods in ps (437.5 MHz core, 250 MHz ingest)
set clk_period 2285.714
set ingest_period 4000.0

# Find the clock ports, which the top and the units name differently
set core_clock_port [get_ports -quiet clk_core_i]
if { [llength $core_clock_port] == 0 } {
  set core_clock_port [get_ports -quiet clk_i]
}
set ingest_clock_port [get_ports -quiet clk_ingest_i]
if { [llength $core_clock_port] == 0 } {
  error "constraint.sdc: the design has neither clk_core_i nor clk_i"
}

create_clock -name core -period $clk_period $core_clock_port
if { [llength $ingest_clock_port] > 0 } {
  create_clock -name ingest -period $ingest_period $ingest_clock_port
}

# Sort the ports by clock domain
set clock_names {clk_core_i clk_i clk_ingest_i}
set ingest_inputs {}
set ingest_outputs {}
set core_inputs {}
set core_outputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if { [lsearch -exact $clock_names $name] >= 0 } {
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

# Budget every port of the top and of every unit by one rule. Outside logic
# takes 55% of the period on each side, so the unit keeps 45% from a flop to
# an output and 45% from an input to a flop. Where two units meet, the driver
# uses at most 45% and the receiver at most 45%, which leaves 10% (229 ps at
# the core clock) for the wires and the top's merge gates between them. A
# path across a unit boundary is therefore timed in two halves that add up to
# at most one period.
set io_share 0.55

# Give an input no less than 20 ps, because a neighbour launches it from a flop
# whose clock-to-output delay at the fast corner is longer (29.6 ps for
# DFFHQNx1 and 33.8 ps for DFFASRHQNx1 into no load). Without it, the reset
# port missed removal by 0.9 ps at the fast corner in the layout of ecc_merge.
# Give an output no minimum delay, so that this side alone meets the hold of
# the neighbour's flop.
set io_input_min 20.0
set io_output_min 0.0

# Find a flop's clock pin of each clock to time the ports from. A neighbour's flop sits
# on the same balanced clock tree, so after clock tree synthesis its data leaves with
# the tree's insertion delay. Timed from the ideal edge instead, every input would
# miss hold by that delay, and the hold buffers for it ran past the repair's buffer
# limit (RSZ-0060). Before clock tree synthesis the pin sees the ideal edge.
proc reference_pin { clock } {
  foreach pin [all_registers -clock $clock -clock_pins] {
    if { ![string match fake* [get_property [get_cells -of_objects $pin] ref_name]] } {
      return $pin
    }
  }
  return ""
}

proc budget_ports { clock period inputs outputs } {
  set reference {}
  set pin [reference_pin $clock]
  if { $pin != "" } {
    set reference [list -reference_pin $pin]
  }
  if { [llength $inputs] > 0 } {
    set_input_delay -max [expr { $::io_share * $period }] -clock $clock {*}$reference $inputs
    set_input_delay -min $::io_input_min -clock $clock {*}$reference $inputs
  }
  if { [llength $outputs] > 0 } {
    set_output_delay -max [expr { $::io_share * $period }] -clock $clock {*}$reference $outputs
    set_output_delay -min $::io_output_min -clock $clock {*}$reference $outputs
  }
}

budget_ports core $clk_period $core_inputs $core_outputs
if { [llength $ingest_clock_port] > 0 } {
  budget_ports ingest $ingest_period $ingest_inputs $ingest_outputs
} elseif { [llength $ingest_inputs] + [llength $ingest_outputs] > 0 } {
  error "constraint.sdc: ingest ports without clk_ingest_i"
}

# Leave untimed a wire from an input to an output where either port belongs
# to a submodule that an own-logic partition cuts out (a port name with a dot,
# such as u_coef.coef_o). Such a wire is a net of the top between two
# partitions, whose own budgets cover it. Synthesis puts a buffer on it.
proc only_buffers { cells } {
  foreach cell $cells {
    # Skip the top instance, which the fan-in search also returns
    if { [get_full_name $cell] == "" } {
      continue
    }
    set master [get_property $cell ref_name]
    if { ![string match BUF* $master] && ![string match HB* $master] } {
      return 0
    }
  }
  return 1
}

foreach port [all_outputs] {
  if { ![only_buffers [get_fanin -to $port -flat -only_cells]] } {
    continue
  }
  set sources [get_fanin -to $port -flat -startpoints_only]
  set cut [string match *.* [get_name $port]]
  foreach source $sources {
    if { [string match *.* [get_full_name $source]] } {
      set cut 1
    }
  }
  if { $cut && [llength $sources] > 0 } {
    set_false_path -from $sources -to $port
  }
}

# No path starts at a reset port of the top. The chip resets are asserted
# asynchronously and released through the reset synchronizer wrapper. A
# unit's reset ports come from that synchronizer's flop and keep their budget.
if { $::env(DESIGN_NAME) == "ebc_top" } {
  set_false_path -from [get_ports {rst_core_ni rst_ingest_ni}]
}

# Time recovery and removal only after placement. Before placement the
# synchronized resets reach thousands of reset pins through unbuffered nets,
# so their delays mean nothing. The synthesis timing script sets
# EBC_UNBUFFERED_RESET.
if { [info exists ::env(EBC_UNBUFFERED_RESET)] && $::env(EBC_UNBUFFERED_RESET) == 1 } {
  set_false_path -to [all_registers -async_pins]
}

# Crossings between the core and ingest clocks. The clocks are not made
# asynchronous groups, because OpenSTA then treats every crossing as a false
# path, and a false path overrides a max delay. Each crossing is listed below
# instead. One that is not listed is timed between the nearest edges of the
# two clocks, and the timing reports count it as unlisted (syn/crossing.tcl).
if { [llength $ingest_clock_port] > 0 } {
  # Bound of every Gray pointer path of the ingest FIFOs. The count entry's
  # pointer moves 4,000 ps before the data pointer, and a synchronizer may
  # resolve one core edge (2,285.7 ps) late, so the entry's path may be at
  # most 1,714 ps slower than the data's. A bound of 1,500 ps on paths that
  # cannot be shorter than zero keeps that skew 214 ps inside the limit, for
  # clock skew, and keeps the bits of each pointer within one write interval
  # (4,000 ps into the core domain, 2,285.7 ps into the ingest domain).
  set crossing_bound 1500.0

  # List every register once, because the search runs for each instance
  set crossing_registers {}
  foreach cell [all_registers -cells] {
    lappend crossing_registers [get_full_name $cell] $cell
  }

  # Find the registers of an instance path whichever divider the netlist keeps
  # (u_data_fifo.u_sync_wr_ptr in a flat netlist, u_read/u_sync_drop where
  # the module is kept). A missing instance stops the constraints, so that
  # no crossing goes untimed by a rename.
  proc crossing_cells { path } {
    set pattern "(^|\[./\])[join $path {[./]}]\[./\]"
    set cells {}
    foreach { name cell } $::crossing_registers {
      if { [regexp -- $pattern $name] } {
        lappend cells $cell
      }
    }
    if { [llength $cells] == 0 } {
      error "constraint.sdc: no registers in [join $path .], so its crossing cannot be constrained"
    }
    return $cells
  }

  # Bound the pointer paths into both synchronizers of both FIFOs. The
  # option -ignore_clock_latency is OpenSTA's -datapath_only. Hold between
  # edges of unknown phase means nothing, so it is not checked.
  foreach fifo {u_data_fifo u_entry_fifo} {
    foreach { sync launch } {u_sync_wr_ptr ingest u_sync_rd_ptr core} {
      set cells [crossing_cells [list $fifo $sync]]
      set_max_delay $crossing_bound -ignore_clock_latency -from [get_clocks $launch] -to $cells
      set_false_path -hold -from [get_clocks $launch] -to $cells
    }
  }

  # Leave the single-bit synchronizers untimed. Only the level of
  # ram_ready_i matters, and each event toggle holds its level for at least
  # an ingest cycle, longer than a core cycle, so every change is seen.
  set_false_path -from [get_clocks core] -to [crossing_cells {u_write u_sync_ram_ready}]
  set_false_path -from [get_clocks ingest] -to [crossing_cells {u_read u_sync_overflow}]
  set_false_path -from [get_clocks ingest] -to [crossing_cells {u_read u_sync_drop}]

  # Leave the other domain's reset untimed into and through each reset
  # synchronizer. Assertion is asynchronous, and release reaches the
  # domain's flops only from the synchronizer's own last stage.
  foreach { sync launch } {u_sync_rst_write core u_sync_rst_read ingest} {
    set cells [crossing_cells [list $sync]]
    set_false_path -from [get_clocks $launch] -to $cells
    set_false_path -from [get_clocks $launch] \
      -through [get_pins -of_objects $cells -filter "direction == output"]
  }
}
