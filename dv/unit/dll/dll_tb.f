+incdir+.
tb_dll_pkg.sv
tb_dll_channel.sv
tb_dll_txb.sv
tb_dll_grant.sv
tb_dll_fct.sv
tb_dll_bc_source.sv
tb_dll_bc_sink.sv
tb_dll_scoreboard.sv
tb_dll_bc_check.sv
tb_dll_spacing.sv
tb_dll_end.sv
tb_sdl_dll.sv
