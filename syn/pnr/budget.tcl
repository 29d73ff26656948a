# Port budgets of unit builds from the timing of the design that contains them

set out_dir $::env(BUDGET_DIR)

foreach lef $::env(STA_LEFS) {
  read_lef $lef
}

# Both corners in one run, so that they time the same buffered netlist. The
# maximum figures are the slow corner's, the minimum figures the more
# demanding of the two.
set corners {slow fast}
define_corners {*}$corners
foreach corner $corners {
  set known {}
  foreach lib [get_libs -quiet *] {
    lappend known [get_name $lib]
  }
  set corner_libs($corner) {}
  foreach file $::env(STA_[string toupper $corner]_LIBS) {
    read_liberty -corner $corner $file
  }
  foreach lib [get_libs *] {
    if {[get_name $lib] ni $known} {
      lappend corner_libs($corner) [get_name $lib]
    }
  }
  if {[llength $corner_libs($corner)] == 0} {
    puts "budget: FAILED, no Liberty file for the $corner corner"
    exit 1
  }
}

read_verilog $::env(STA_NETLIST)
link_design -hier $::env(LMT_TOP)
read_sdc $::env(STA_SDC)
foreach name {clk_period io_max input_min output_min} {
  if {![info exists ::$name]} {
    puts "budget: FAILED, the constraints set no $name"
    exit 1
  }
}
set period $::clk_period


proc max_of {values} {
  set best ""
  foreach value $values {
    if {$value eq "" || [string match *INF $value]} {
      continue
    }
    if {$best eq "" || $value > $best} {
      set best $value
    }
  }
  return $best
}

proc min_of {values} {
  set best ""
  foreach value $values {
    if {$value eq "" || [string match *INF $value]} {
      continue
    }
    if {$best eq "" || $value < $best} {
      set best $value
    }
  }
  return $best
}

# A path's arrival and slack are in seconds, and an unconstrained one has a
# slack of 1e30.
proc finite {seconds} {
  return [expr {abs($seconds) < 1e20}]
}

proc in_ns {seconds} {
  return [sta::time_sta_ui $seconds]
}

# get_property gives a pin's arrival and slack over all corners at once, so
# that an arrival of one corner could meet a slack of the other. We walk the
# pin's paths instead, and the corner of each path is the second field of
# its tag. Keys are corner, max or min, rise or fall, and arrival or slack:
# the latest (max) or earliest (min) arrival and the worst slack.
proc pin_times {pin} {
  set times [dict create]
  foreach vertex [$pin vertices] {
    if {$vertex eq "" || $vertex eq "NULL"} {
      continue
    }
    foreach min_max {max min} {
      foreach rf {rise fall} {
        set iter [$vertex path_iterator $rf $min_max]
        while {[$iter has_next]} {
          set path [$iter next]
          set corner [lindex [$path tag] 1]
          if {$corner ni $::corners} {
            puts "budget: FAILED, path tag {[$path tag]} at [get_full_name $pin] names no corner"
            exit 1
          }
          set arrival [$path arrival]
          set slack [$path slack]
          set key [list $corner $min_max $rf]
          if {[finite $arrival]} {
            if {![dict exists $times {*}$key arrival]} {
              dict set times {*}$key arrival $arrival
            } elseif {($min_max eq "max") == ($arrival > [dict get $times {*}$key arrival])} {
              dict set times {*}$key arrival $arrival
            }
          }
          if {[finite $slack]} {
            if {![dict exists $times {*}$key slack] || $slack < [dict get $times {*}$key slack]} {
              dict set times {*}$key slack $slack
            }
          }
        }
        $iter finish
      }
    }
  }
  return $times
}

# A pin that the slow corner times and the fast corner does not, or the
# reverse, means that one corner's cells or constraints are missing.
set corner_gaps 0

proc check_corners {pin times} {
  foreach min_max {max min} {
    set timed {}
    foreach corner $::corners {
      if {[dict exists $times $corner $min_max]} {
        lappend timed $corner
      }
    }
    if {[llength $timed] != 0 && [llength $timed] != [llength $::corners]} {
      incr ::corner_gaps
      if {$::corner_gaps <= 10} {
        puts "budget: [get_full_name $pin] has $min_max paths at $timed only"
      }
    }
  }
}

# Arrival at a unit input is the arrival at the leaf pin that drives its net.
# The required time at a unit output is taken over the loads outside the
# unit only, because its own loads are timed inside the build.
proc pin_budget {pin inst_name} {
  set net [get_nets -of_objects $pin]
  set prefix "$inst_name/"
  set arr_max {}
  set arr_min {}
  set req_max {}
  set req_min {}
  foreach other [sta::net_connected_pins_sorted $net] {
    if {[$other is_hierarchical]} {
      continue
    }
    set name [get_full_name $other]
    set inside [string equal -length [string length $prefix] $prefix $name]
    set dir [get_property $other direction]
    if {[$other is_top_level_port]} {
      # a top port faces the block's peer, which the constraints describe
      if {$dir eq "input"} {
        lappend arr_max $::io_max
        lappend arr_min $::input_min
      } else {
        lappend req_max [expr {$::clk_period - $::io_max}]
        lappend req_min [expr {-$::output_min}]
      }
      continue
    }
    if {$inside || ($dir ne "output" && $dir ne "input")} {
      continue
    }
    set times [pin_times $other]
    check_corners $other $times
    foreach rf {rise fall} {
      if {$dir eq "output"} {
        if {[dict exists $times slow max $rf arrival]} {
          lappend arr_max [in_ns [dict get $times slow max $rf arrival]]
        }
        foreach corner $::corners {
          if {[dict exists $times $corner min $rf arrival]} {
            lappend arr_min [in_ns [dict get $times $corner min $rf arrival]]
          }
        }
        continue
      }
      if {[dict exists $times slow max $rf arrival] && [dict exists $times slow max $rf slack]} {
        lappend req_max [in_ns [expr {[dict get $times slow max $rf arrival] + [dict get $times slow max $rf slack]}]]
      }
      foreach corner $::corners {
        if {[dict exists $times $corner min $rf arrival] && [dict exists $times $corner min $rf slack]} {
          lappend req_min [in_ns [expr {[dict get $times $corner min $rf arrival] - [dict get $times $corner min $rf slack]}]]
        }
      }
    }
  }
  return [list [max_of $arr_max] [min_of $arr_min] [min_of $req_max] [max_of $req_min]]
}


# BUDGETS holds triples of build name, module name and a glob that the
# instance path must match. The instances and their pins are taken before
# buffering, because repair_design adds ports to the modules that a buffered
# net crosses. The filter of get_cells does not see the module name of a
# hierarchical instance, so every instance is looked at once, and one whose
# reference is in no Liberty library is a module. A leaf cell without a
# Liberty cell at one of the corners has already stopped the run at the link
# (STA-1112).
set all_cells [get_cells -hierarchical *]
set module_cells {}
array unset is_module
foreach inst $all_cells {
  set ref [get_property $inst ref_name]
  if {![info exists is_module($ref)]} {
    set is_module($ref) 1
    foreach lib $corner_libs(slow) {
      if {[llength [get_lib_cells -quiet $lib/$ref]] > 0} {
        set is_module($ref) 0
        break
      }
    }
  }
  if {$is_module($ref)} {
    lappend module_cells $inst $ref
  }
}

set missing {}
foreach {build module path} $::env(BUDGETS) {
  set names {}
  foreach {inst ref} $module_cells {
    if {$ref eq $module || [string match "${module}\$*" $ref]} {
      set inst_name [get_full_name $inst]
      if {![string match $path $inst_name]} {
        continue
      }
      lappend names $inst_name
      set pins($inst_name) [get_pins -of_objects $inst]
    }
  }
  # A build whose module the netlist lacks (a netlist older than the RTL)
  # gets no file, and the run fails after writing the others.
  if {[llength $names] == 0} {
    puts "budget: FAILED, no instance of $module matching $path in $::env(LMT_TOP), no budget for $build"
    lappend missing $build
    continue
  }
  set instances($build) $names
}

# same buffering as sta_synth.tcl, so the budgets match make synth's timing
set sta_recovery_removal_checks_enabled 0
set_max_fanout 16 [current_design]
repair_design -pre_placement
report_worst_slack -max -digits 3
foreach corner $corners {
  set scene [sta::find_scene $corner]
  puts [format "budget: %s corner, worst setup slack %.3f ns, worst hold slack %.3f ns" $corner \
    [sta::time_sta_ui [sta::worst_slack_scene $scene max]] [sta::time_sta_ui [sta::worst_slack_scene $scene min]]]
}
sta::find_requireds

# A module with several instances gets the tightest figure of each port over
# all of them. Every file is written only once every build has its figures.
foreach {build module path} $::env(BUDGETS) {
  if {$build in $missing} {
    continue
  }
  set names $instances($build)
  array unset in_max
  array unset in_min
  array unset out_max
  array unset out_min
  array unset seen
  array unset bus
  foreach inst_name $names {
    foreach pin $pins($inst_name) {
      # one figure per bus, so that a build at a reduced size, whose buses
      # are narrower, takes the same file
      set port [regsub {\[[0-9]+\]$} [get_name $pin] {}]
      if {$port ne [get_name $pin]} {
        set bus($port) 1
      }
      set seen($port) [get_property $pin direction]
      if {$port eq "clk" || $port eq "rst_n"} {
        continue
      }
      lassign [pin_budget $pin $inst_name] a_max a_min r_max r_min
      if {$seen($port) eq "input"} {
        if {$a_max ne ""} {
          lappend in_max($port) $a_max
        }
        if {$a_min ne ""} {
          lappend in_min($port) $a_min
        }
      } else {
        if {$r_max ne ""} {
          lappend out_max($port) [expr {$period - $r_max}]
        }
        if {$r_min ne ""} {
          lappend out_min($port) [expr {-$r_min}]
        }
      }
    }
  }

  set lines {}
  set untimed {}
  foreach port [lsort -dictionary [array names seen]] {
    if {$port eq "clk" || $port eq "rst_n"} {
      continue
    }
    if {[info exists bus($port)]} {
      set object "\[get_ports {$port\[*\]}\]"
    } else {
      set object "\[get_ports {$port}\]"
    }
    if {$seen($port) eq "input"} {
      if {[info exists in_max($port)]} {
        lappend lines "set_input_delay -max [format %.3f [max_of $in_max($port)]] -clock clk $object"
      } else {
        lappend untimed $port
      }
      if {[info exists in_min($port)]} {
        lappend lines "set_input_delay -min [format %.3f [min_of $in_min($port)]] -clock clk $object"
      }
    } else {
      if {[info exists out_max($port)]} {
        lappend lines "set_output_delay -max [format %.3f [max_of $out_max($port)]] -clock clk $object"
      } else {
        lappend untimed $port
      }
      if {[info exists out_min($port)]} {
        lappend lines "set_output_delay -min [format %.3f [min_of $out_min($port)]] -clock clk $object"
      }
    }
  }
  set budget_lines($build) $lines
  set budget_untimed($build) $untimed
  set budget_ports($build) [llength [array names seen]]
}

if {$corner_gaps > 0} {
  puts "budget: FAILED, $corner_gaps pins timed at one corner only, no file written"
  exit 1
}

foreach {build module path} $::env(BUDGETS) {
  if {$build in $missing} {
    continue
  }
  set file [open "$out_dir/$build.sdc" w]
  puts $file "# Port budget of $module ([llength $instances($build)] instances) from $::env(LMT_TOP)"
  puts $file "# Generated by make $::env(BUDGET_TARGET) (syn/pnr/budget.tcl) from the make synth netlist, not edited by hand"
  puts $file "# Maximum delays are slow-corner figures. The build reads this one file at both corners, so each"
  puts $file "# minimum delay is the more demanding of the slow and fast corners: the earlier input arrival and"
  puts $file "# the later hold requirement at the outputs."
  foreach line $budget_lines($build) {
    puts $file $line
  }
  puts $file "# ports without a timed path in $::env(LMT_TOP), left at the constraints' default: [llength $budget_untimed($build)]"
  close $file
  puts "budget: $build from [llength $instances($build)] instances of $module, $budget_ports($build) ports, [llength $budget_untimed($build)] without a timed path"
}

if {[llength $missing] > 0} {
  puts "budget: FAILED, no budget for [join $missing {, }]"
  exit 1
}
