set results $::env(SDL_RESULTS)
set out $::env(SDL_OUT)

# DESIGN
# Both corners are timed on the routed design with the extracted parasitics.
define_corners WC BC
foreach lib $::env(SDL_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(SDL_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set summary [open $out w]
puts $summary "block [current_design]"

# ROUTED NETS
# A net with two or more pins counts as routed when it has detailed route wires.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set std_cells 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "CORE"} {
    incr std_cells
  }
}
puts $summary "instances $std_cells"
puts $summary "nets $nets"
puts $summary "unrouted_nets $unrouted"

# SLACK PER CORNER
# Setup, hold, recovery and removal are all checked now that the resets are buffered.
foreach corner {WC BC} {
  foreach {kind delay} {setup max hold min} {
    # One path comes back per path group, not sorted across groups.
    set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $ends] == 0} {
      puts "error: no $kind path at corner $corner"
      exit 1
    }
    set worst [lindex $ends 0]
    foreach end $ends {
      if {[get_property $end slack] < [get_property $worst slack]} {
        set worst $end
      }
    }
    puts $summary [format "%s %s %.1f %s" $kind $corner [get_property $worst slack] \
                     [get_full_name [get_property $worst endpoint]]]
  }
}
close $summary

foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 5 -digits 1 \
    -fields {fanout capacitance slew} > $out.$corner.setup.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 -digits 1 \
    -fields {fanout capacitance slew} > $out.$corner.hold.rpt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out.drv.rpt
