+incdir+.
tb_lane_pkg.sv
tb_sdl_lane.sv
