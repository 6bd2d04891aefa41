sdl_mgmt_pkg.sv
sdl_mgmt_counter.sv
sdl_mgmt_events.sv
sdl_mgmt.sv
