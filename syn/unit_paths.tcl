set out $::env(SDL_OUT)
set period 3200

# DESIGN
# One instance of a unit is linked from the netlist of synth-units and timed alone, slow
# corner, ideal clocks and no wires.
foreach lib $::env(SDL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SDL_NETLIST)
# OpenSTA keeps the brackets of an escaped module name escaped.
link_design [string map {[ \\[ ] \\]} $::env(SDL_MODULE)]
set sta_recovery_removal_checks_enabled 0

# Inputs are launched and outputs captured by two virtual clocks of the core clock period,
# so that every path is found by where it starts and ends. Each delay below is the period
# less the slack, that is the arrival with the setup time of the capturing register added.
create_clock -name clk -period $period [get_ports clk]
foreach port [get_ports -quiet rx_clk*] {
  create_clock -name [get_name $port] -period $period $port
}
create_clock -name port_in -period $period
create_clock -name port_out -period $period
set_input_delay 0 -clock port_in [all_inputs -no_clocks]
set_output_delay 0 -clock port_out [all_outputs]

# PORT BUSES
set buses [dict create]
set clock_ports [get_ports clk]
foreach port [get_ports -quiet rx_clk*] {
  lappend clock_ports $port
}
foreach {direction ports} [list clock $clock_ports input [all_inputs -no_clocks] \
                             output [all_outputs]] {
  foreach port $ports {
    set bus [regsub {\[[0-9]+\]$} [get_name $port] {}]
    dict lappend buses $bus $port
    dict set directions $bus $direction
  }
}

proc bus_of {pin} {
  return [regsub {\[[0-9]+\]$} [get_full_name $pin] {}]
}

# The worst path to each output bus, from the given start.
proc worst_outputs {from} {
  set worst [dict create]
  foreach end [find_timing_paths -path_delay max -from $from -to [get_clocks port_out] \
                 -group_path_count 1000000 -endpoint_path_count 1] {
    set bus [bus_of [get_property $end endpoint]]
    set delay [expr {$::period - [get_property $end slack]}]
    if {![dict exists $worst $bus] || $delay > [dict get $worst $bus]} {
      dict set worst $bus $delay
    }
  }
  return $worst
}

set report [open $out w]
puts $report "unit $::env(SDL_MODULE)"
dict for {bus ports} $buses {
  puts $report "port $bus [dict get $directions $bus] [llength $ports]"
}

# REGISTERS TO OUTPUTS
set launch [get_clocks -quiet {clk rx_clk*}]
dict for {bus delay} [worst_outputs $launch] {
  puts $report [format "reg %s %.1f" $bus $delay]
}

# INPUTS TO OUTPUTS AND REGISTERS
set capture [get_clocks -quiet {clk rx_clk*}]
dict for {bus ports} $buses {
  if {[dict get $directions $bus] ne "input"} {
    continue
  }
  dict for {to delay} [worst_outputs $ports] {
    puts $report [format "path %s %s %.1f" $bus $to $delay]
  }
  set ends [find_timing_paths -path_delay max -from $ports -to $capture -group_path_count 1]
  set worst ""
  foreach end $ends {
    set delay [expr {$period - [get_property $end slack]}]
    if {$worst eq "" || $delay > $worst} {
      set worst $delay
    }
  }
  if {$worst ne ""} {
    puts $report [format "capture %s %.1f" $bus $worst]
  }
}
puts $report "end"
close $report
