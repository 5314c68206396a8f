# Open nets and the worst setup and hold endpoints of the routed block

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
puts "signoff nets $signal_nets without wires $open_nets"

foreach corner $::env(CORNERS) {
  puts "signoff corner $corner setup"
  report_checks -path_delay max -corner $corner -format end -group_path_count 5
  puts "signoff corner $corner hold"
  report_checks -path_delay min -corner $corner -format end -group_path_count 5
}
