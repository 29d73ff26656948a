# Hold repair settings of a build, for the repairs after clock tree synthesis
# and after global routing

rename repair_timing_helper repair_timing_helper_default
proc repair_timing_helper { args } {
  # In a build of a RAM wrapper without registers, every input port drives an
  # SRAM pin directly, and the 0.3 ns earliest input change is far short of
  # the macros' hold time. The default cap (20 % of the instances, which are
  # mostly tap cells here) stopped hold repair with 0.49 ns still missing.
  if { [info exists ::env(PNR_MAX_BUFFER_PERCENT)] && $::env(PNR_MAX_BUFFER_PERCENT) ne "" } {
    lappend args -max_buffer_percent $::env(PNR_MAX_BUFFER_PERCENT)
  }

  # The macros' own clock tree is balanced against the registers' tree with
  # delay buffers, and the routed build can put it later than the repair's
  # estimate does. A hold uncertainty on the macros' clock pins raises the
  # margin of their checks alone, and it is removed after the repair, so that
  # the written constraints and the final checks never carry it.
  set clock_pins {}
  if { [info exists ::env(PNR_MACRO_HOLD_MARGIN)] && $::env(PNR_MACRO_HOLD_MARGIN) ne "" } {
    set extra [expr { $::env(PNR_MACRO_HOLD_MARGIN) - $::env(HOLD_SLACK_MARGIN) }]
    set macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*" *]
    set clock_pins [get_pins -quiet -of_objects $macros -filter "is_clock == 1"]
    if { $extra > 0 && [llength $clock_pins] > 0 } {
      puts "hold margin $::env(PNR_MACRO_HOLD_MARGIN) ns at [llength $macros] macros"
      set_clock_uncertainty -hold $extra $clock_pins
    } else {
      set clock_pins {}
    }
  }

  try {
    repair_timing_helper_default {*}$args
  } finally {
    if { [llength $clock_pins] > 0 } {
      unset_clock_uncertainty -hold $clock_pins
    }
  }
}
