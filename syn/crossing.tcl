# Clock crossing paths

# Count the endpoints of timed paths from one clock to another. A bounded
# endpoint is reached under a max delay exception, and any other timed
# endpoint is a crossing that the constraints do not list. Pass -scenes to
# pick a corner.
proc crossing_paths { args } {
  set bounded 0
  set worst ""
  set unlisted 0
  set names {}
  foreach clock [all_clocks] {
    lappend names [get_name $clock]
  }
  foreach launch $names {
    foreach capture $names {
      if { $launch == $capture } {
        continue
      }
      foreach delay {max min} {
        set paths [find_timing_paths -path_delay $delay -from [get_clocks $launch] \
          -to [get_clocks $capture] {*}$args -group_path_count 1000000 -endpoint_path_count 1 \
          -sort_by_slack]
        foreach path $paths {
          if { $delay == "max" && [$path is_path_delay] } {
            incr bounded
            set slack [get_property $path slack]
            if { $worst == "" || $slack < $worst } {
              set worst $slack
            }
          } else {
            incr unlisted
            puts "crossing: unlisted $delay path from $launch to $capture,\
              [get_full_name [get_property $path startpoint]] ->\
              [get_full_name [get_property $path endpoint]]"
          }
        }
      }
    }
  }
  return [list $bounded $worst $unlisted]
}

# Format the counts for a report line
proc crossing_text { counts } {
  lassign $counts bounded worst unlisted
  if { $bounded == 0 } {
    return "0 bounded, $unlisted unlisted"
  }
  return [format "%d bounded, worst slack %.1f ps, %d unlisted" $bounded $worst $unlisted]
}
