# With SDL_RESULTS set, one routed block is timed and its summary written. With
# SDL_SUMMARIES set, the summaries of a list of blocks are checked and printed as one table.

proc fail {message} {
  puts "error: $message"
  exit 1
}

if {[info exists ::env(SDL_RESULTS)]} {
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
  puts $summary "rtl_commit $::env(SDL_COMMIT)"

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

  # ROUTER VIOLATIONS
  # The detailed router prints a count after every iteration, and the last one stands.
  set drc ""
  set log [open $::env(SDL_ROUTE_LOG)]
  foreach line [split [read $log] "\n"] {
    regexp {Number of violations = ([0-9]+)} $line match drc
  }
  close $log
  if {$drc eq ""} {
    fail "no violation count in $::env(SDL_ROUTE_LOG)"
  }
  puts $summary "drc_violations $drc"

  # SLACK PER CORNER
  # Setup, hold, recovery and removal are all checked now that the resets are buffered.
  foreach corner {WC BC} {
    foreach {kind delay} {setup max hold min} {
      # One path comes back per path group, not sorted across groups.
      set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
      if {[llength $ends] == 0} {
        fail "no $kind path at corner $corner"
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
  exit 0
}

# SUMMARY TABLE
# Every line of a summary must match one of these patterns, and every pattern must be seen
# exactly once. A block without a summary did not finish and fails.
set patterns {
  block         {^block ([A-Za-z0-9_]+)$}
  rtl_commit    {^rtl_commit ([0-9a-f]+(-modified)?)$}
  instances     {^instances ([0-9]+)$}
  nets          {^nets ([0-9]+)$}
  unrouted_nets {^unrouted_nets ([0-9]+)$}
  drc           {^drc_violations ([0-9]+)$}
  setup_WC      {^setup WC (-?[0-9]+\.[0-9]) \S+$}
  hold_WC       {^hold WC (-?[0-9]+\.[0-9]) \S+$}
  setup_BC      {^setup BC (-?[0-9]+\.[0-9]) \S+$}
  hold_BC       {^hold BC (-?[0-9]+\.[0-9]) \S+$}
}
set row "%-10s %-18s %9s %15s %5s %9s %9s %8s %8s  %s"
puts [format $row block rtl_commit cells "routed nets" drc "setup WC" "setup BC" \
        "hold WC" "hold BC" result]
set failed 0
foreach path $::env(SDL_SUMMARIES) {
  set name [file tail [file dirname $path]]
  regsub {^pnr-} $name {} name
  if {![file exists $path]} {
    puts [format $row $name - - - - - - - - "not finished"]
    set failed 1
    continue
  }
  set file [open $path]
  set lines [split [string trimright [read $file] "\n"] "\n"]
  close $file
  set values [dict create]
  foreach line $lines {
    set found 0
    foreach {key pattern} $patterns {
      if {[regexp $pattern $line match value]} {
        if {[dict exists $values $key]} {
          fail "$path: second $key line"
        }
        dict set values $key $value
        set found 1
        break
      }
    }
    if {!$found} {
      fail "$path: unparsed line '$line'"
    }
  }
  foreach {key pattern} $patterns {
    if {![dict exists $values $key]} {
      fail "$path: no $key line"
    }
  }

  set result pass
  if {[dict get $values unrouted_nets] != 0 || [dict get $values drc] != 0} {
    set result fail
  }
  foreach key {setup_WC setup_BC hold_WC hold_BC} {
    if {[dict get $values $key] < 0} {
      set result fail
    }
  }
  if {$result ne "pass"} {
    set failed 1
  }
  set routed "[expr {[dict get $values nets] - [dict get $values unrouted_nets]}]/[dict get $values nets]"
  puts [format $row [dict get $values block] [dict get $values rtl_commit] \
          [dict get $values instances] $routed [dict get $values drc] \
          [dict get $values setup_WC] [dict get $values setup_BC] [dict get $values hold_WC] \
          [dict get $values hold_BC] $result]
}
exit $failed
