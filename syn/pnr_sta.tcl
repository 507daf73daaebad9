# Routed timing at both corners

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] crossing.tcl]

proc fail { message } {
  puts "pnr_sta: ERROR $message"
  exit 1
}

foreach name {EBC_REPORT EBC_BUILD EBC_UNIT DESIGN_NAME RESULTS_DIR LOG_DIR CORNERS} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    fail "$name is not set"
  }
}
foreach file {6_final.odb 6_final.sdc} {
  if { ![file exists $::env(RESULTS_DIR)/$file] } {
    fail "no $file in $::env(RESULTS_DIR)"
  }
}

# Load the routed design with its extracted parasitics
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
if { ![file exists $::env(RESULTS_DIR)/6_final.spef] } {
  fail "no 6_final.spef, so the routed wires have no parasitics"
}
read_spef $::env(RESULTS_DIR)/6_final.spef

# Count cells and macros
set block [ord::get_db_block]
set cell_total 0
set macro_total 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if { $type == "CORE" } {
    incr cell_total
  } elseif { $type == "BLOCK" } {
    incr cell_total
    incr macro_total
  }
}

# Find signal nets with pins but no wire
set net_total 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr net_total
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}

# Take the router's last violation count
set route_log $::env(LOG_DIR)/5_2_route.log
if { [catch { open $route_log r } stream] } {
  fail "no detailed routing log: $stream"
}
set violations ""
foreach line [split [read $stream] "\n"] {
  regexp {Number of violations = ([0-9]+)} $line -> violations
}
close $stream
if { $violations == "" } {
  fail "the detailed routing log gives no violation count"
}

# Time setup and hold at each corner
set corner_lines {}
foreach corner $::env(CORNERS) {
  set slacks {}
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
      -sort_by_slack]
    if { [llength $paths] == 0 } {
      fail "no $delay path at corner $corner"
    }
    set worst [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set slack [get_property $path slack]
      if { $slack < $worst } {
        set worst $slack
      }
    }
    lappend slacks $worst
  }
  lappend corner_lines [format "Corner %s: setup %.1f ps, hold %.1f ps" $corner {*}$slacks]
  lappend corner_lines "Corner $corner crossings: [crossing_text [crossing_paths -scenes $corner]]"
}

# Write the report
set out [open $::env(EBC_REPORT) w]
puts $out "Routed timing of partition $::env(EBC_UNIT) ($::env(DESIGN_NAME)) of the $::env(EBC_BUILD) build"
puts $out ""
puts $out "Cells: $cell_total"
puts $out "Macros: $macro_total"
puts $out "Signal nets: $net_total, unrouted: $unrouted"
puts $out "Router DRC violations: $violations"
foreach line $corner_lines {
  puts $out $line
}
close $out

# Print the worst path of each corner in full
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -fields {slew cap fanout} -digits 1
  report_checks -path_delay min -scenes $corner -fields {slew cap fanout} -digits 1
}

puts "pnr_sta: done"
exit 0
