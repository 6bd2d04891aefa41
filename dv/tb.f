+incdir+tests
tb/sdl_tb_pkg.sv
tb/sdl_tb_reg_pkg.sv
tb/sdl_tb_cable.sv
tb/sdl_tb_axis_source.sv
tb/sdl_tb_axis_sink.sv
tb/sdl_tb_bc_source.sv
tb/sdl_tb_bc_sink.sv
tb/sdl_tb_apb_master.sv
tb/sdl_tb_lane_monitor.sv
tb/sdl_tb_link_monitor.sv
tb/sdl_tb_ack_monitor.sv
tb/sdl_tb_scoreboard.sv
tb/sdl_tb_port_probe.sv
tb/sdl_tb_flip_check.sv
tb/sdl_tb_link_probe.sv
tb/sdl_tb_arbiter_model.sv
tb/sdl_tb_cover.sv
tb/sdl_tb_top.sv
