# Slow-corner synthesis of one top
#
# Run by syn.sh, which passes the settings in the environment.

set top $env(SYN_TOP)
set out $env(SYN_OUT)

# Expand a file list, following nested -f lines
proc list_files {list} {
  set files {}
  set channel [open $list]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[list_files $nested]
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> folders]} {
      foreach folder [split [string trimright $folders +] +] {
        lappend ::include_folders $folder
      }
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

# Read cells, then macros
foreach library $env(SYN_LIBS) {
  read_liberty $library
}
read_lef $env(SYN_LEFS)
set_dont_use $env(SYN_DONT_USE)
set_thread_count $env(SYN_THREADS)

# Keep every register's polarity for the equivalence check, and gate each
# synchronous reset at the data pin, so that a reset clears unknown values
# when the netlist is simulated from X
set_design_rules -same_polarity
set_reset_gates

# Read the design
set include_folders {}
set sources {}
foreach item $env(SYN_SOURCES) {
  if {[string match *.f $item]} {
    lappend sources {*}[list_files $item]
  } else {
    lappend sources $item
  }
}
set parameters {}
foreach parameter $env(SYN_PARAMS) {
  lappend parameters -parameter $parameter
}
foreach folder $include_folders {
  lappend parameters -include $folder
}
read_rtl -top $top {*}$parameters $sources
if {$env(SYN_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYN_KEEP)
}
read_sdc $env(SYN_SDC)

# Keep the inner stages for the equivalence checker where asked
set stage_args {}
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES)} {
  lappend stage_args -stages $out/stages
}
synthesize {*}$stage_args

# Write the netlist and reports
write_netlist $out/$top.v
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# Time single paths only where asked, because the flat timing graph of the
# whole top needs more memory than the synthesis itself
if {!$env(SYN_PATHS)} {
  exit 0
}
report_checks -path_count 10 > $out/paths.rpt
report_checks -path_count 1000 -format end > $out/endpoints.rpt

# Stop at the worst paths and ends where asked (2), which spares the
# per-instance summary its walk over every register of the whole top
if {$env(SYN_PATHS) == 2} {
  exit 0
}
report_check_types -max_slew -max_capacitance -max_fanout > $out/drv.rpt

# Summarize setup slack by instance below the top
set macro_pins {}
foreach macro [get_cells -quiet -filter {is_macro == true} *] {
  lappend macro_pins {*}[get_pins -quiet -filter {direction == input} -of_objects $macro]
}
set ends [dict create]
foreach pin [concat [all_registers -data_pins] $macro_pins [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  if {[get_property $pin is_port]} {
    set unit (outputs)
  } else {
    set parts [split [regsub {/[^/]*$} [get_full_name $pin] {}] ./]
    set unit (self)
    if {[llength $parts] > 1} {
      set unit [lindex $parts 0]
    }
    if {[llength $parts] > 2 && [string match g_* $unit]} {
      set unit $unit.[lindex $parts 1]
    }
    set unit [regsub -all {\[[0-9]+\]} $unit {}]
  }
  dict lappend ends $unit [list $slack $pin]
}

set order {}
dict for {unit list} $ends {
  set list [lsort -real -index 0 $list]
  dict set ends $unit $list
  lappend order [list [lindex $list 0 0] $unit]
}
set channel [open $out/units.rpt w]
puts $channel [format "%-24s %8s %8s %10s %14s" unit ends failing worst total_negative]
foreach entry [lsort -real -index 0 $order] {
  set unit [lindex $entry 1]
  set list [dict get $ends $unit]
  set failing 0
  set negative 0.0
  foreach end $list {
    set slack [lindex $end 0]
    if {$slack >= 0} {
      break
    }
    incr failing
    set negative [expr {$negative + $slack}]
  }
  puts $channel [format "%-24s %8d %8d %10.1f %14.1f" $unit [llength $list] $failing \
      [lindex $list 0 0] $negative]
}
close $channel

# List the ten worst ends of each instance, and the worst path in full
foreach entry [lsort -real -index 0 $order] {
  set unit [lindex $entry 1]
  set list [dict get $ends $unit]
  foreach report {unit_ends unit_paths} {
    set channel [open $out/$report.rpt a]
    puts $channel "== $unit"
    close $channel
  }
  set pins {}
  foreach end [lrange $list 0 9] {
    lappend pins [lindex $end 1]
  }
  report_checks -to $pins -path_count 10 -format end >> $out/unit_ends.rpt
  report_checks -to [lrange $pins 0 0] >> $out/unit_paths.rpt
}
report_checks -from [all_registers -clock_pins] -path_count 1000 -format end > $out/register_ends.rpt
