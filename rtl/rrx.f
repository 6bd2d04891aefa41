sdl_rrx_pkg.sv
sdl_rrx_ident.sv
sdl_rrx_frame.sv
sdl_rrx_seq.sv
sdl_rrx_hold.sv
sdl_rrx_bc_hold.sv
sdl_rrx.sv
