+incdir+.
tb_sdl_mlane_rx.sv
