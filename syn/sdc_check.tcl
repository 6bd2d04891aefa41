set netlist $::env(SDL_NETLIST)
set unit $::env(SDL_UNIT)
set out $::env(SDL_OUT)

# UNIT MODULE
# The unit netlist names a kept module type$instance path, and the first instance of the
# unit is taken.
set module ""
set handle [open $netlist]
while {[gets $handle line] >= 0} {
  if {[regexp {^module \\?([^\s(]+)} $line match name]
      && ($name eq $unit || [string first "$unit\$" $name] == 0)} {
    set module $name
    break
  }
}
close $handle
if {$module eq ""} {
  puts "error: no module of $unit in $netlist"
  exit 1
}

# DESIGN
read_lef $::env(SDL_TECH_LEF)
foreach lef $::env(SDL_LEFS) {
  read_lef $lef
}
foreach lib $::env(SDL_LIBS) {
  read_liberty $lib
}
read_verilog $netlist

# OpenSTA keeps the brackets of an escaped module name escaped.
link_design [string map {[ \\[ ] \\]} $module]
read_sdc $::env(SDL_SDC)
set sta_recovery_removal_checks_enabled 0

set report [open $out w]
puts $report "unit $unit"
puts $report "module $module"
puts $report "receive_clocks $num_lanes"
puts $report "sync_cells [llength $sync_inputs]"
puts $report "eb_storage_cells [llength $eb_storage]"
puts $report "reset_sync_cells [llength $reset_syncs]"

# SETUP CHECKS
# Every input but the clocks needs an input delay and every output an output delay. The
# counts are taken from the warnings of check_setup, and a line that is not understood stops
# the check.
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  -multiple_clock -loops > $out.setup
set counts [dict create no_input_delay 0 no_output_delay 0 unconstrained_endpoints 0 \
              no_clock 0 multiple_clock 0 loops 0]
set handle [open $out.setup]
foreach line [split [read $handle] \n] {
  if {![regexp {^Warning: There (is|are) ([0-9]+) (.*)\.$} $line match verb count what]} {
    continue
  }
  switch -glob -- $what {
    "input port* missing set_input_delay" { dict set counts no_input_delay $count }
    "output port* missing set_output_delay" { dict set counts no_output_delay $count }
    "unconstrained endpoint*" { dict set counts unconstrained_endpoints $count }
    "unclocked register/latch pin*" { dict set counts no_clock $count }
    "register/latch pin* clocked by more than one clock" { dict set counts multiple_clock $count }
    "combinational loop*" { dict set counts loops $count }
    default {
      puts "error: sdc_check.tcl does not know the check_setup line: $line"
      exit 1
    }
  }
}
close $handle
dict for {name count} $counts {
  puts $report "$name $count"
}
puts $report "ports [expr {[llength [all_inputs]] + [llength [all_outputs]]}]"

# SLACK PER CLOCK
foreach clock [all_clocks] {
  set name [get_name $clock]
  set ends [find_timing_paths -path_delay max -path_group $name -group_path_count 1]
  if {[llength $ends] == 0} {
    puts "error: no constrained setup path in clock $name"
    exit 1
  }
  puts $report [format "slack %s %.1f" $name [get_property [lindex $ends 0] slack]]
}
close $report

# VERDICT
dict for {name count} $counts {
  if {$count != 0} {
    puts "error: $unit has $count $name"
    exit 1
  }
}
