# CLOCKS
# The core clock and every recovered receive clock run at the lane word rate (6.25 Gbaud over
# 20 bits). Time is in picoseconds.
set clk_period 3200
set io_max [expr {0.2 * $clk_period}]
set io_min 50

create_clock -name clk -period $clk_period [get_ports clk]

# A one-lane netlist has scalar lane ports, so lane ports are found by name and bit order. A
# unit netlist names the receive data phy_rx_data, the codec rx_data.
proc lane_bits {bases} {
  set bits {}
  foreach base $bases {
    foreach port [get_ports -quiet $base*] {
      set index 0
      regexp {\[([0-9]+)\]$} [get_name $port] match index
      lappend bits [list $index $port]
    }
  }
  set ports {}
  foreach bit [lsort -integer -index 0 $bits] {
    lappend ports [lindex $bit 1]
  }
  return $ports
}

set rx_clk_ports [lane_bits rx_clk]
set rx_data_ports [lane_bits {rx_data phy_rx_data}]
set rx_rst_ports [lane_bits rx_rst_n]
set num_lanes [llength $rx_clk_ports]
for {set lane 0} {$lane < $num_lanes} {incr lane} {
  create_clock -name rx_clk_$lane -period $clk_period [lindex $rx_clk_ports $lane]
}

if {[llength $rx_data_ports] != 20 * $num_lanes || [llength $rx_rst_ports] != $num_lanes} {
  error "constraint.sdc: receive data or reset ports do not match $num_lanes receive clocks"
}

# INPUTS
# Each lane's receive data and reset belong to its own recovered clock, every other port to
# the core clock. The loss-of-signal inputs and rst_n are asynchronous and are constrained to
# the core clock only so that they carry a delay like every other port.
set lane_port_names {}
foreach port [concat $rx_data_ports $rx_rst_ports] {
  lappend lane_port_names [get_name $port]
}
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $lane_port_names [get_name $port]] < 0} {
    lappend core_inputs $port
  }
}
set_input_delay -max $io_max -clock clk $core_inputs
set_input_delay -min $io_min -clock clk $core_inputs

for {set lane 0} {$lane < $num_lanes} {incr lane} {
  set lane_inputs [lrange $rx_data_ports [expr {20 * $lane}] [expr {20 * $lane + 19}]]
  lappend lane_inputs [lindex $rx_rst_ports $lane]
  set_input_delay -max $io_max -clock rx_clk_$lane $lane_inputs
  set_input_delay -min $io_min -clock rx_clk_$lane $lane_inputs
}

# OUTPUTS
# All outputs, the PHY transmit interface included, are launched by the core clock.
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# EXCEPTION CELLS
# Cells are found by instance name. A ? stands for the hierarchy separator, which is a dot
# in the flattened netlist and a slash where synthesis kept a module.
set sync_inputs [get_cells -quiet {*_sync?meta*}]
set eb_storage [get_cells -quiet {*u_eb?u_storage?*}]
set reset_syncs [get_cells -quiet {*u_core_reset?* *u_rx_reset?* *u_eb_reset_sync?*}]

# A block with a receive clock has all three kinds, and an exception that matched nothing
# there would leave a crossing timed as synchronous. The other units of the codec have
# none, and each exception below is applied only where its cells exist.
if {$num_lanes > 0} {
  foreach {name cells} [list sdl_sync $sync_inputs sdl_ram_2clk $eb_storage \
                          sdl_reset_sync $reset_syncs] {
    if {[llength $cells] == 0} {
      error "constraint.sdc: no $name cells found"
    }
  }
}

# CLOCK CROSSINGS
# The receive clocks are asynchronous to the core clock. Every path into the first stage of
# an sdl_sync instance is limited to one period rather than cut, so that the bits of a Gray
# pointer reach the synchronizer within one destination clock of each other. Hold is not
# checked there because the launch and capture edges are unrelated.
if {[llength $sync_inputs] > 0} {
  set_max_delay $clk_period -to $sync_inputs
  set_false_path -hold -to $sync_inputs
}

# An elastic buffer entry is read on the core clock only after its write pointer has passed
# sdl_sync, two core clock edges after it was written, so the path from the storage to the
# core clock has a whole period plus the synchronizer delay. It is limited to one period.
if {[llength $eb_storage] > 0} {
  set_max_delay $clk_period -from $eb_storage -to [get_clocks clk]
  set_false_path -hold -from $eb_storage -to [get_clocks clk]
}

# RESETS
# Resets assert asynchronously and are released by the two flip-flops of an sdl_reset_sync,
# so the path into those flip-flops is not timed. The synchronized reset is timed as usual.
if {[llength $reset_syncs] > 0} {
  set_false_path -to $reset_syncs
}
