sdl_lane_pkg.sv
sdl_enc8b10b.sv
sdl_dec8b10b.sv
sdl_lane_rx.sv
sdl_lane_eb.sv
sdl_lane_bucket.sv
sdl_lane_fsm.sv
sdl_lane_tx.sv
sdl_lane.sv
