# Constraint completeness checks shared by the synthesis and layout timing scripts

namespace eval nvr {
  variable input_delays
  variable output_delays
  variable false_from
  variable clock_ports
}

# Written constraints
#
# We read back what write_sdc gives for the loaded design, so the checks see the constraints as the
# timer holds them, whatever Tcl built them. Every command of the file is either recorded, or known
# to leave the set of timed paths alone, or fails the check.
proc nvr::record_objects {kind args} {
  set names {}
  foreach arg $args {
    if {[string index $arg 0] ne "-"} {
      set names [concat $names $arg]
    }
  }
  set objects {}
  foreach name $names {
    lappend objects [list $kind $name]
  }
  return $objects
}

# write_sdc gathers several object lists into one with list
proc nvr::join_objects {args} {
  return [concat {*}$args]
}

proc nvr::record_port_delay {direction args} {
  variable input_delays
  variable output_delays
  set edges {rise fall}
  set bounds {min max}
  set clock ""
  set values {}
  for {set i 0} {$i < [llength $args]} {incr i} {
    set arg [lindex $args $i]
    switch -- $arg {
      -rise { set edges rise }
      -fall { set edges fall }
      -min { set bounds min }
      -max { set bounds max }
      -clock { incr i; set clock [lindex $args $i] }
      -reference_pin { incr i }
      -add_delay - -clock_fall - -source_latency_included - -network_latency_included {}
      default {
        if {[string index $arg 0] eq "-" && ![string is double -strict $arg]} {
          error "unparsed option $arg of set_${direction}_delay"
        }
        lappend values $arg
      }
    }
  }
  if {[llength $values] != 2} {
    error "unparsed set_${direction}_delay $args"
  }
  if {$clock eq ""} {
    return
  }
  foreach object [lindex $values 1] {
    lassign $object kind name
    if {$kind ne "port"} {
      error "set_${direction}_delay on $kind $name"
    }
    foreach edge $edges {
      foreach bound $bounds {
        if {$direction eq "input"} {
          dict set input_delays $name $bound $edge 1
        } else {
          dict set output_delays $name $bound $edge 1
        }
      }
    }
  }
}

# Only a false path from ports alone, on both edges, can excuse an untimed endpoint
proc nvr::record_false_path {args} {
  variable false_from
  set checks {setup hold}
  set from {}
  set restricted 0
  for {set i 0} {$i < [llength $args]} {incr i} {
    set arg [lindex $args $i]
    switch -- $arg {
      -setup { set checks setup }
      -hold { set checks hold }
      -from { incr i; set from [concat $from [lindex $args $i]] }
      -to - -through - -rise_from - -fall_from - -rise_to - -fall_to - -rise_through - -fall_through {
        incr i
        set restricted 1
      }
      -rise - -fall { set restricted 1 }
      -reset_path {}
      default { error "unparsed option $arg of set_false_path" }
    }
  }
  if {$restricted} {
    return
  }
  foreach object $from {
    lassign $object kind name
    if {$kind eq "port"} {
      foreach check $checks {
        dict set false_from $name $check 1
      }
    }
  }
}

proc nvr::record_clock {args} {
  variable clock_ports
  foreach arg $args {
    foreach object $arg {
      if {[llength $object] == 2 && [lindex $object 0] eq "port"} {
        dict set clock_ports [lindex $object 1] 1
      }
    }
  }
}

proc nvr::ignore {args} {
}

proc nvr::read_written_constraints {path} {
  variable input_delays {}
  variable output_delays {}
  variable false_from {}
  variable clock_ports {}
  write_sdc -no_timestamp $path

  set reader [interp create]
  foreach command [$reader eval {info commands}] {
    $reader hide $command
  }
  $reader alias list nvr::join_objects
  $reader alias get_ports nvr::record_objects port
  $reader alias get_pins nvr::record_objects pin
  $reader alias get_cells nvr::record_objects cell
  $reader alias get_nets nvr::record_objects net
  $reader alias get_clocks nvr::record_objects clock
  $reader alias set_input_delay nvr::record_port_delay input
  $reader alias set_output_delay nvr::record_port_delay output
  $reader alias set_false_path nvr::record_false_path
  $reader alias create_clock nvr::record_clock
  $reader alias create_generated_clock nvr::record_clock

  # Bounds, which leave every path timed, and environment and design rules
  foreach command {set_max_delay set_min_delay set_multicycle_path current_design
    set_clock_uncertainty set_propagated_clock set_clock_latency set_clock_transition set_load
    set_driving_cell set_input_transition set_max_transition set_max_capacitance set_max_fanout
    set_fanout_load set_port_fanout_number set_timing_derate set_operating_conditions
    set_wire_load_mode set_wire_load_model set_units} {
    $reader alias $command nvr::ignore
  }

  set file [open $path]
  set text [read $file]
  close $file
  set status [catch {$reader eval $text} message]
  interp delete $reader
  if {$status} {
    error "unparsed constraint in $path: $message"
  }
}

# Port delays
#
# Every input but a clock source needs an input delay, and every output but one that carries a
# clock an output delay, each for both edges at the minimum and at the maximum.
proc nvr::check_port_delays {} {
  variable input_delays
  variable output_delays
  variable clock_ports
  set missing 0
  set clock_outputs {}
  foreach port [all_inputs] {
    set name [get_full_name $port]
    if {[dict exists $clock_ports $name]} {
      continue
    }
    foreach bound {min max} {
      foreach edge {rise fall} {
        if {![dict exists $input_delays $name $bound $edge]} {
          puts "  no $bound input delay ($edge) on $name"
          incr missing
        }
      }
    }
  }
  foreach port [all_outputs] {
    set name [get_full_name $port]
    if {[llength [get_property [sta::get_port_pin $port] clocks]] > 0} {
      lappend clock_outputs $name
      continue
    }
    foreach bound {min max} {
      foreach edge {rise fall} {
        if {![dict exists $output_delays $name $bound $edge]} {
          puts "  no $bound output delay ($edge) on $name"
          incr missing
        }
      }
    }
  }
  foreach name $clock_outputs {
    puts "  clock output $name"
  }
  puts "port delays missing $missing"
  puts "clock outputs [llength $clock_outputs]"
  return $missing
}

proc nvr::untimed {slack} {
  expr {![string is double -strict $slack] || abs($slack) >= 1e29}
}

# Timing endpoints
#
# Every data endpoint needs a setup and a hold check, unless every start point behind it is a port
# under a false path for that check. A timing update leaves constant endpoints (a tie cell on an
# output, say) out of the endpoint list, because they have nothing to time.
proc nvr::check_endpoints {} {
  variable false_from
  sta::find_timing
  set count 0
  array set excepted {setup 0 hold 0}
  array set untimed {setup 0 hold 0}
  foreach pin [sta::endpoints] {
    if {[llength [get_property $pin clocks]] > 0} {
      continue
    }
    if {[sta::Pin_is_driver $pin] && ![sta::Pin_is_load $pin]} {
      continue
    }
    incr count
    set name [get_full_name $pin]
    foreach {check property} {setup slack_max hold slack_min} {
      if {![nvr::untimed [get_property $pin $property]]} {
        continue
      }
      set starts {}
      foreach start [get_fanin -to $pin -flat -startpoints_only] {
        if {[get_full_name $start] ne $name} {
          lappend starts [get_full_name $start]
        }
      }
      set explained [expr {[llength $starts] > 0}]
      foreach start $starts {
        if {![dict exists $false_from $start $check]} {
          set explained 0
        }
      }
      if {$explained} {
        puts "  excepted $check $name from [join $starts]"
        incr excepted($check)
      } else {
        puts "  untimed $check $name from [join $starts]"
        incr untimed($check)
      }
    }
  }
  puts "endpoints $count"
  puts "excepted endpoints setup $excepted(setup) hold $excepted(hold)"
  puts "untimed endpoints setup $untimed(setup) hold $untimed(hold)"
  return [expr {$untimed(setup) + $untimed(hold)}]
}

# Unclocked registers, loops and generated clocks without a path to their master
proc nvr::check_timing_graph {} {
  set problems 0
  foreach {figure flags} {unclocked {0 0 0 1 0 0 0} loops {0 0 0 0 0 1 0}
    "generated clocks unreachable" {0 0 0 0 0 0 1}} {
    set count 0
    foreach error [sta::check_timing_cmd {*}$flags] {
      puts "  [lindex $error 0]"
      foreach object [lrange $error 1 end] {
        puts "    $object"
      }
      incr count [expr {max(1, [llength $error] - 1)}]
    }
    puts "$figure $count"
    incr problems $count
  }
  return $problems
}

proc nvr::report_clocks {} {
  sta::update_generated_clks
  if {[llength [all_clocks]] == 0} {
    puts "no clock"
    return 1
  }
  foreach clock [all_clocks] {
    puts [format "clock %s period %.1f" [get_full_name $clock] [get_property $clock period]]
  }
  return 0
}
