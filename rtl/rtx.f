sdl_rtx_pkg.sv
sdl_rtx_bcast.sv
sdl_rtx_retry.sv
sdl_rtx_out.sv
sdl_rtx_beat.sv
sdl_rtx_resent.sv
sdl_rtx_frame.sv
sdl_rtx.sv
