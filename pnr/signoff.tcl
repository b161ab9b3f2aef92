# Sign-off figures of the final layout

set reports $::env(REPORTS_DIR)
set block [ord::get_db_block]
set channel [open [file join $reports 6_signoff.rpt] w]

# Name the layout that the figures belong to
puts $channel "design [$block getName]"
puts $channel "instances [llength [$block getInsts]]"

# List the clocks as timed
foreach clock [all_clocks] {
  set sources [lmap pin [get_property $clock sources] {get_full_name $pin}]
  puts $channel [format "clock %s period %.4f virtual %d sources %s" [get_name $clock] \
    [get_property $clock period] [get_property $clock is_virtual] [join $sources " "]]
}

# List the block's ports
foreach port [get_ports *] {
  set direction [get_property $port direction]
  if {$direction in {input output inout}} {
    puts $channel "port $direction [get_full_name $port]"
  }
}

# Record the Liberty files and the worst setup and hold slack of each corner
foreach scene [get_scenes] {
  set corner [get_name $scene]
  set libraries "${corner}_LIB_FILES"
  if {[info exists ::env($libraries)]} {
    foreach library $::env($libraries) {
      puts $channel "library $corner [file tail $library]"
    }
  }
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $channel [format "corner %s setup %.4f hold %.4f" $corner $setup $hold]
}

# Count signal nets with pins but no wire
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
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

# Count drivers of loaded nets that timing sees without extracted parasitics
# A driver whose net has no other pin has no wire and no parasitics, and is not counted.
set annotation [file join $reports 6_signoff_parasitics.rpt]
report_parasitic_annotation -report_unannotated > $annotation
set file [open $annotation r]
set unannotated 0
set unknown 0
foreach line [split [read $file] "\n"] {
  if {![regexp {^\s+(\S+)$} $line -> name]} {
    continue
  }
  set term [$block findITerm $name]
  if {$term eq "NULL"} {
    set term [$block findBTerm $name]
  }
  if {$term eq "NULL"} {
    incr unknown
    continue
  }
  set net [$term getNet]
  if {$net ne "NULL" && [$net getITermCount] + [$net getBTermCount] >= 2} {
    incr unannotated
  }
}
close $file
puts $channel "unannotated_drivers $unannotated"
puts $channel "unknown_drivers $unknown"

# Write the constraints as timed and the timing checks of the constraints
write_sdc -no_timestamp [file join $reports 6_signoff.sdc]
check_setup -verbose > [file join $reports 6_signoff_setup.rpt]

puts $channel "end"
close $channel
puts "signoff: wrote [file join $reports 6_signoff.rpt]"
