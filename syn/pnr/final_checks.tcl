# Worst and total slack per corner, power grid connectivity, and signal nets
# left without wires

set out [open $::env(REPORTS_DIR)/6_lmt_checks.rpt w]

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $out [format "corner %s %s worst %.3f total %.3f" $corner $check \
      [sta::time_sta_ui $worst] [sta::time_sta_ui $total]]
  }
}

# Recovery and removal at the asynchronous reset pins, per corner. A build
# whose flip-flops have no reset pin, a unit without a reset port, or one whose
# reset is cut (lmt_reset_sync's asynchronous input), says so instead of giving
# a slack.
set reset_pins [get_pins -quiet -hierarchical -filter "direction == input" */RESET_B]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    if { [llength $reset_pins] == 0 } {
      puts $out "corner $corner $check none no asynchronous reset pin"
      continue
    }

    # flip-flops without reset are mapped with their reset pin tied off
    if { [llength [get_ports -quiet rst_n]] == 0 } {
      puts $out "corner $corner $check none no reset port"
      continue
    }
    set paths [find_timing_paths -to $reset_pins -path_delay $min_max -scenes [sta::find_scene $corner] \
      -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts $out "corner $corner $check none reset cut at rst_n"
      continue
    }
    set worst [get_property [lindex $paths 0] slack]
    puts $out [format "corner %s %s worst %.3f pins %d" $corner $check $worst \
      [llength $reset_pins]]
  }
}

# Every shape and every supply pin of VDD and VSS, the macros' VDD!,
# VDDARRAY! and VSS! among them, must reach the grid.
foreach net {VDD VSS} {
  if { [catch {check_power_grid -net $net -error_file $::env(REPORTS_DIR)/6_lmt_grid_$net.rpt} connected] } {
    puts "power grid check of $net: $connected"
    set connected 0
  }
  puts $out "power grid $net connected $connected"
}

# A net with two or more pins needs a wire. Power nets are special nets.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [lsearch {SIGNAL CLOCK RESET} [$net getSigType]] < 0 } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $out "unrouted nets $unrouted"
close $out
