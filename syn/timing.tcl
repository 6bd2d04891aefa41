set build $::env(SDL_BUILD)
set results $::env(SDL_RESULTS)
set out $::env(SDL_OUT)

# DESIGN
foreach lib $::env(SDL_LIBS) {
  read_liberty $lib
}
read_db $results/1_synth.odb
read_sdc $results/1_synth.sdc

# Recovery and removal are left out because the resets are not buffered before placement.
set sta_recovery_removal_checks_enabled 0

set summary [open $out/summary.txt w]
puts $summary "build $build"

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set std_cells 0
set std_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr std_cells
    set std_area [expr {$std_area + $area}]
  }
}
puts $summary "std_cells $std_cells"
puts $summary [format "std_cell_area %.1f" $std_area]
puts $summary "macros $macros"
puts $summary [format "macro_area %.1f" $macro_area]

# SETUP SLACK PER CLOCK
# Paths under a set_max_delay exception fall in the path delay group and are reported apart.
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
foreach group [concat $clocks {{path delay}}] {
  set ends [find_timing_paths -path_delay max -path_group [list $group] -group_path_count 1]
  if {[llength $ends] == 0} {
    if {$group ne "path delay"} {
      puts "error: no constrained setup path in clock $group"
      exit 1
    }
    continue
  }
  set slack [get_property [lindex $ends 0] slack]
  set name [string map {{ } _} $group]
  puts $summary [format "slack %s %.1f" $name $slack]
}

# CLOCK CROSSINGS
# Up to 64 paths to each endpoint between two clocks are checked. Each must end in a
# synchronizer or start in elastic buffer storage, and any other is listed.
set crossings 0
set unexpected 0
set crossing_report [open $out/crossings.rpt w]
foreach from $clocks {
  foreach to $clocks {
    if {$from eq $to} {
      continue
    }
    set ends [find_timing_paths -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 100000 -endpoint_path_count 64 -unique_paths_to_endpoint]
    foreach end $ends {
      incr crossings
      set start_pin [get_full_name [get_property $end startpoint]]
      set end_pin [get_full_name [get_property $end endpoint]]
      if {[string match {*_sync?meta*} $end_pin] || [string match {*u_eb?u_storage?*} $start_pin]} {
        continue
      }
      incr unexpected
      puts $crossing_report "$from -> $to: $start_pin -> $end_pin"
    }
  }
}
close $crossing_report
puts $summary "crossing_paths $crossings"
puts $summary "unexpected_crossings $unexpected"
close $summary

# REPORTS
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $out/setup_paths.rpt
report_tns -digits 1 > $out/tns.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
