# Sign-off figures of the final layout

set report [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set channel [open $report w]

# Record the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $channel [format "corner %s setup %.4f hold %.4f" $corner $setup $hold]
}

# Count signal nets with pins but no wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET SCAN ANALOG TIEOFF}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets $unrouted_nets"
puts $channel "routed [expr {[design_is_routed] ? 1 : 0}]"
close $channel
puts "signoff: wrote $report"
