# UNIT HIERARCHY
# The flow's own synthesis is run with every instance down to two levels below the codec kept
# as a module, so that the statistics can be split by instance. Instance names start with u_,
# generate blocks with g_, and only the former count as a level.
yosys -import
set units_json $::env(SDL_UNITS_JSON)
read_rtlil $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil

set keep {}
foreach module [tee -q -s result.string select -list-mod *] {
  set separator [string first "\$" $module]
  if {$separator < 0} {
    continue
  }
  set levels 0
  foreach name [split [string range $module [expr {$separator + 1}] end] .] {
    if {[string match u_* $name]} {
      incr levels
    }
  }
  if {$levels >= 2 && $levels <= 3} {
    lappend keep $module
  }
}
if {[llength $keep] == 0} {
  error "units.tcl: no unit instances found"
}
puts "units.tcl: keeping [llength $keep] instances"

design -reset
set ::env(SYNTH_KEEP_MODULES) $keep
source $::env(SCRIPTS_DIR)/synth.tcl

# STATISTICS
tee -q -o $units_json stat -json {*}$lib_args
