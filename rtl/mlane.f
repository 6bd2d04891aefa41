sdl_mlane_deskew.sv
sdl_mlane_link.sv
sdl_mlane_tx.sv
sdl_mlane_rx.sv
sdl_mlane.sv
