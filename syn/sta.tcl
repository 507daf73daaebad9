# Slow-corner timing of the synthesized netlist

proc fail { message } {
  puts "sta: ERROR $message"
  exit 1
}

foreach name {EBC_NETLIST EBC_SDC EBC_REPORT EBC_FAILING EBC_BUILD EBC_UNIT DESIGN_NAME WC_LIB_FILES
  TECH_LEF SC_LEF REPORTS_DIR} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    fail "$name is not set"
  }
}

# Units and ring parts that a path is charged to, by instance name
set unit_instances {
  u_ingest u_control u_model_eval u_packetizer u_ring u_resampler u_rotator u_pfb u_fft
  u_channel u_spectrometer u_sync_core_reset u_sync_ingest_reset u_skew u_rx u_tx u_engine u_rows
}

proc unit_of { name } {
  set units {}
  foreach token [split [string map {"\\" ""} $name] "./"] {
    regsub {\[.*$} $token "" token
    if { [lsearch -exact $::unit_instances $token] >= 0 } {
      lappend units [string range $token 2 end]
    }
  }
  if { [llength $units] == 0 } {
    return "top"
  }
  return [join $units "."]
}

source [file join [file dirname [info script]] crossing.tcl]

# Load the slow corner and the design
puts "sta: reading [llength $::env(WC_LIB_FILES)] Liberty files of the slow corner"
foreach lib $::env(WC_LIB_FILES) {
  if { [catch { read_liberty $lib } message] } {
    fail "cannot read $lib: $message"
  }
}
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  if { [catch { read_lef $lef } message] } {
    fail "cannot read $lef: $message"
  }
}
puts "sta: reading $::env(EBC_NETLIST)"
if { [catch { read_verilog $::env(EBC_NETLIST) } message] } {
  fail "cannot read the netlist: $message"
}
if { [catch { link_design $::env(DESIGN_NAME) } message] } {
  fail "cannot link $::env(DESIGN_NAME): $message"
}
if { [catch { read_sdc -echo $::env(EBC_SDC) } message] } {
  fail "cannot read the constraints: $message"
}

# Check that every port and endpoint is constrained
puts "sta: checking constraints"
set setup_ok [check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -loops]
if { $setup_ok != 1 } {
  fail "check_setup found unconstrained ports, endpoints or loops"
}

# Count cells and macros
puts "sta: counting cells"
set cell_total 0
set macro_total 0
array set macro_count {}
foreach cell [get_cells *] {
  set master [get_property $cell ref_name]
  incr cell_total
  if { [string match fake* $master] } {
    incr macro_total
    set key "$master [unit_of [get_full_name $cell]]"
    if { [info exists macro_count($key)] } {
      incr macro_count($key)
    } else {
      set macro_count($key) 1
    }
  }
}
if { $cell_total == 0 } {
  fail "the netlist has no cells"
}

# Take the cell area from the synthesis report
set area ""
if { [catch { open $::env(REPORTS_DIR)/synth_stat.txt r } stat] } {
  fail "no synthesis statistics: $stat"
}
foreach line [split [read $stat] "\n"] {
  if { [regexp -nocase {chip area.*?([0-9.]+)\s*$} $line -> value] } {
    set area $value
  }
}
close $stat
if { $area == "" } {
  fail "the synthesis statistics give no chip area"
}

# Find the worst paths, each clock's worst path and every failing endpoint
puts "sta: timing setup paths"
set worst_paths [find_timing_paths -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack]
if { [llength $worst_paths] == 0 } {
  fail "no timed setup path"
}

# Copy each path out at once, because a later search frees the path objects
proc path_record { path } {
  set endpoint [get_full_name [get_property $path endpoint]]
  return [list [get_property $path slack] [get_name [get_property $path endpoint_clock]] \
    [unit_of $endpoint] [get_full_name [get_property $path startpoint]] $endpoint]
}

set worst_records {}
array set worst {}
foreach path $worst_paths {
  set record [path_record $path]
  lappend worst_records $record
  lassign $record slack clock
  if { ![info exists worst($clock)] || $slack < $worst($clock) } {
    set worst($clock) $slack
  }
}
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
foreach clock $clock_names {
  if { ![info exists worst($clock)] } {
    fail "no setup path is captured by clock $clock"
  }
}

# Find combinational paths from an input to an output. The port budget
# cannot close them, because it gives each side of a unit boundary its own
# share of the period.
set through_paths [find_timing_paths -path_delay max -from [all_inputs] -to [all_outputs] \
  -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
set through_count [llength $through_paths]
set through_worst ""
foreach path $through_paths {
  set slack [get_property $path slack]
  if { $through_worst == "" || $slack < $through_worst } {
    set through_worst $slack
  }
}

# Check the paths between the clocks
set crossings [crossing_paths]

set failing [find_timing_paths -path_delay max -group_path_count 10000000 \
  -endpoint_path_count 1 -slack_max 0.0 -sort_by_slack]

# Charge every failing endpoint to the unit of its end point
array set unit_failing {}
array set unit_worst {}
set tns 0.0
set failing_count 0
set out [open $::env(EBC_FAILING) w]
puts $out "slack_ps\tclock\tunit\tstartpoint\tendpoint"
foreach path $failing {
  lassign [path_record $path] slack clock unit startpoint endpoint
  if { $slack >= 0 } {
    continue
  }
  set tns [expr { $tns + $slack }]
  incr failing_count
  puts $out [format "%.1f\t%s\t%s\t%s\t%s" $slack $clock $unit $startpoint $endpoint]
  if { [info exists unit_failing($unit)] } {
    incr unit_failing($unit)
    if { $slack < $unit_worst($unit) } {
      set unit_worst($unit) $slack
    }
  } else {
    set unit_failing($unit) 1
    set unit_worst($unit) $slack
  }
}
close $out

# Write the report
puts "sta: writing $::env(EBC_REPORT)"
set out [open $::env(EBC_REPORT) w]
puts $out "Synthesis and slow-corner timing of unit $::env(EBC_UNIT) ($::env(DESIGN_NAME)) of the $::env(EBC_BUILD) build"
puts $out ""
puts $out "Cells (standard cells and macros): $cell_total"
puts $out "Cell area in um^2, macros included: $area"
puts $out "Macros: $macro_total"
puts $out [format "  %-20s %-14s %6s" "macro" "unit" "count"]
foreach key [lsort [array names macro_count]] {
  puts $out [format "  %-20s %-14s %6d" [lindex $key 0] [lindex $key 1] $macro_count($key)]
}
puts $out ""
puts $out "Worst setup slack per clock (ps):"
foreach clock $clock_names {
  puts $out [format "  %-8s %9.1f" $clock $worst($clock)]
}
puts $out [format "Failing setup endpoints: %d, total negative slack %.1f ps" \
  $failing_count $tns]
if { $through_count == 0 } {
  puts $out "Outputs reached from an input: 0"
} else {
  puts $out [format "Outputs reached from an input: %d, worst slack %.1f ps" $through_count \
    $through_worst]
}
puts $out "Crossings: [crossing_text $crossings]"
puts $out ""
puts $out "Failing endpoints by unit (count, worst slack in ps):"
if { $failing_count == 0 } {
  puts $out "  none"
}
foreach unit [lsort [array names unit_failing]] {
  puts $out [format "  %-20s %8d %9.1f" $unit $unit_failing($unit) $unit_worst($unit)]
}
puts $out ""
puts $out "Ten worst setup paths:"
puts $out [format "  %9s  %-6s  %-14s  %s" "slack_ps" "clock" "unit" "startpoint -> endpoint"]
foreach record [lrange [lsort -real -index 0 $worst_records] 0 9] {
  lassign $record slack clock unit startpoint endpoint
  puts $out [format "  %9.1f  %-6s  %-14s  %s -> %s" $slack $clock $unit $startpoint $endpoint]
}
close $out

# Print the worst path in full
report_checks -path_delay max -group_path_count 1 -fields {fanout capacitance slew} -digits 1

puts "sta: done"
exit 0
