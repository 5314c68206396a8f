# Sign-off figures of the routed block, one line each, then the worst paths

# Nets without wires
set block [ord::get_db_block]
set signal_nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts "signoff nets $signal_nets open $open_nets"

# Design rules of the final routes, checked again
# Each violation of the report starts with a line of its type.
set drc_report [file join $::env(REPORTS_DIR) signoff_drc.rpt]
drt::check_drc -output_file $drc_report
set stream [open $drc_report]
set drc_count [llength [lsearch -all [split [read $stream] "\n"] "violation type:*"]]
close $stream
puts "signoff drc $drc_count"

# Worst slack of each check at each corner
# Recovery and removal share the late and early searches with setup and
# hold, so every path group is searched and the check role sorts them.
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set worst [dict create]
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                        -group_path_count 20 -endpoint_path_count 1] {
      set role [$path_end check_role]
      if {[string match *recovery* $role]} {
        set check recovery
      } elseif {[string match *removal* $role]} {
        set check removal
      } elseif {$delay eq "max"} {
        set check setup
      } else {
        set check hold
      }
      set slack [get_property $path_end slack]
      if {![dict exists $worst $check] || $slack < [lindex [dict get $worst $check] 0]} {
        dict set worst $check [list $slack [get_full_name [get_property $path_end endpoint]]]
      }
    }
    dict for {check figure} $worst {
      lassign $figure slack endpoint
      puts [format "signoff slack %s %s %.1f %s" $corner $check $slack $endpoint]
    }
  }
}

# Port latency as the timer used it
# Every port delay must count from the one pin that the layout constraints
# in this folder name as the reference. For each port, corner and search,
# the launch of an input and the capture of an output show the last pin of
# the clock path before the external delay, and its time less the clock edge
# is the latency used. The arrival of the rising edge at the reference pin
# gives the early and late values that the searches must have used.
proc port_clock_arrival {report side} {
  set edge none
  set found [list none none]
  foreach line [split $report "\n"] {
    if {[regexp {^\s*[-0-9.]+\s+([-0-9.]+)\s+clock \S+ \((rise|fall) edge\)} $line -> time]} {
      set edge $time
    } elseif {[regexp {^\s*[-0-9.]+\s+([-0-9.]+)\s+[\^v]\s+(\S+)\s+\(} $line -> time pin]} {
      if {$edge ne "none"} {
        set found [list $pin [format %.2f [expr {$time - $edge}]]]
      }
    } elseif {[string match "* $side external delay*" $line]} {
      return $found
    }
  }
  return [list none none]
}

set reference_pattern none
set stream [open [file join [file dirname [info script]] $::env(DESIGN_NAME).sdc]]
regexp {set port_reference_pins \[get_pins -quiet \{([^\}]*)\}\]} [read $stream] -> reference_pattern
close $stream
set reference_matches [get_pins -quiet $reference_pattern]
set reference_pin none
if {[llength $reference_matches] == 1} {
  set reference_pin [get_full_name [lindex $reference_matches 0]]
}
puts "signoff port_reference_pin $reference_pin matches [llength $reference_matches]"

foreach corner $::env(CORNERS) {
  set early none
  set late none
  if {$reference_pin ne "none"} {
    sta::with_output_to_variable report {report_arrival -scene $corner -digits 2 [get_pins $reference_pin]}
    foreach line [split $report "\n"] {
      regexp {^\(\S+ \^\) r ([-0-9.]+):([-0-9.]+)} $line -> early late
    }
  }
  puts "signoff port_reference $corner $early $late"
}

# One line a corner, search and side: the lowest and highest latency of the
# ports timed from the reference, their number, the ports timed from another
# pin and the ports that no path reaches
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    foreach side {input output} {
      set lowest none
      set highest none
      set timed 0
      set other 0
      set pathless 0
      if {$side eq "input"} {
        set ports [all_inputs -no_clocks]
      } else {
        set ports [all_outputs]
      }
      foreach port $ports {
        if {$side eq "input"} {
          sta::with_output_to_variable report {
            report_checks -from $port -path_delay $delay -corner $corner -format full_clock_expanded
          }
        } else {
          sta::with_output_to_variable report {
            report_checks -to $port -path_delay $delay -corner $corner -format full_clock_expanded
          }
        }
        if {![regexp {slack \((MET|VIOLATED)\)} $report]} {
          incr pathless
          continue
        }
        lassign [port_clock_arrival $report $side] pin latency
        if {$pin ne $reference_pin || $latency eq "none"} {
          incr other
          continue
        }
        incr timed
        if {$lowest eq "none" || $latency < $lowest} {
          set lowest $latency
        }
        if {$highest eq "none" || $latency > $highest} {
          set highest $latency
        }
      }
      puts "signoff port_latency $corner $delay $side $lowest $highest $timed $other $pathless"
    }
  }
}

# Insertion delay and skew of the tree at each corner
foreach corner $::env(CORNERS) {
  sta::with_output_to_variable report {report_clock_latency -clock clk -corner $corner}
  set latency_min none
  set latency_max none
  set skew none
  foreach line [split $report "\n"] {
    if {[regexp {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $line -> low high]} {
      set latency_min $low
      set latency_max $high
    }
    if {[regexp {^\s*([-0-9.]+)\s+skew\s*$} $line -> value]} {
      set skew $value
    }
    if {[regexp {^fall} $line]} {
      break
    }
  }
  puts "signoff tree $corner latency $latency_min $latency_max skew $skew"
}
report_clock_skew -clock clk

# Ports without a minimum or a maximum delay
# Each finding of the check is one line of its report, so any line at all
# counts against the ports, whatever its wording. The check runs after the
# slack search to keep the messages of a timing update out of its report.
set port_report [file join $::env(REPORTS_DIR) signoff_port_delays.rpt]
check_setup -verbose -no_input_delay -no_output_delay > $port_report
set stream [open $port_report]
set findings [lsearch -all -inline -not [split [read $stream] "\n"] {}]
close $stream
set ports [expr {[llength [all_inputs -no_clocks]] + [llength [all_outputs]]}]
puts "signoff ports $ports undelayed [llength $findings]"
foreach line $findings {
  puts "  $line"
}

# Area of the cells, fillers left out
report_design_area

# Worst endpoints of each path group
foreach corner $::env(CORNERS) {
  puts "signoff paths $corner late"
  report_checks -path_delay max -corner $corner -format end -group_path_count 5
  puts "signoff paths $corner early"
  report_checks -path_delay min -corner $corner -format end -group_path_count 5
}
