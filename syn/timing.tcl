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

# WORST REGISTERS
# The worst endpoint of each register, with the bit indices and the cell suffix dropped from
# its name, for the ten worst registers of each clock.
set endpoint_report [open $out/endpoints.rpt w]
foreach clock $clocks {
  puts $endpoint_report "clock $clock"
  set ends [find_timing_paths -path_delay max -path_group $clock -group_path_count 100000 \
    -endpoint_path_count 1]
  set seen {}
  foreach end $ends {
    set end_pin [get_full_name [get_property $end endpoint]]
    regsub -all {\[[0-9]+\]} $end_pin {[*]} register
    regsub {(\$_[A-Za-z0-9_]+)?/[A-Za-z_0-9\[\]*]+$} $register {} register
    if {[lsearch -exact $seen $register] >= 0} {
      continue
    }
    lappend seen $register
    puts $endpoint_report [format "  %8.1f  %s" [get_property $end slack] $register]
    puts $endpoint_report "            from [get_full_name [get_property $end startpoint]]"
    if {[llength $seen] == 10} {
      break
    }
  }
}
close $endpoint_report

# WATCHED PATHS
# The column recall makes a lane's state reach the transmit word of every lane in one cycle
# (lane_stat to lane_tx_word in sdl_mlane_tx). With more than one lane, the paths from lane 1
# to lane 0 can only pass through it. With one lane, every path from the lane's state to its
# transmit word is taken. The head-word select of each VC buffer is a read multiplexer on its
# prefetch ring, timed from the ring head pointer and from the ring words.
set lane_state_cells [get_cells -quiet {*g_lane?1?.u_lane.u_fsm.*}]
if {[llength $lane_state_cells] == 0} {
  set lane_state_cells [get_cells -quiet {*g_lane?0?.u_lane.u_fsm.*}]
}
set watched [list \
  "column recall" $lane_state_cells [get_cells -quiet {*g_lane?0?.u_lane.u_tx.word_q*}] \
  "TX head pointer" [get_cells -quiet {*u_tx?u_store?prefetch_head_q*}] {} \
  "TX head words" [get_cells -quiet {*u_tx?u_store?prefetch_q*}] {} \
  "RX head pointer" [get_cells -quiet {*u_rx?u_store?prefetch_head_q*}] {} \
  "RX head words" [get_cells -quiet {*u_rx?u_store?prefetch_q*}] {}]
set watched_report [open $out/watched_paths.rpt w]
foreach {name from to} $watched {
  if {[llength $from] == 0} {
    puts "error: no start cells for the watched path $name"
    exit 1
  }
  if {[llength $to] > 0} {
    set ends [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1]
  } else {
    set ends [find_timing_paths -path_delay max -from $from -group_path_count 1]
  }
  if {[llength $ends] == 0} {
    puts "error: no timed path for the watched path $name"
    exit 1
  }
  set end [lindex $ends 0]
  set key [string map {{ } _} $name]
  puts $summary [format "watched %s %.1f" $key [get_property $end slack]]
  puts $watched_report [format "%s: slack %.1f" $name [get_property $end slack]]
  puts $watched_report "  from [get_full_name [get_property $end startpoint]]"
  puts $watched_report "  to   [get_full_name [get_property $end endpoint]]"
}
close $watched_report
close $summary

# REPORTS
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $out/setup_paths.rpt
report_tns -digits 1 > $out/tns.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
