sdl_fv_deskew.sv
sdl_fv_eb.sv
sdl_fv_mac.sv
sdl_fv_sim.sv
sdl_fv_retry.sv
sdl_fv_rrx.sv
