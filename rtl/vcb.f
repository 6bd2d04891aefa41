sdl_vcb_store.sv
sdl_vcb_tx.sv
sdl_vcb_rx.sv
sdl_vcb_fct.sv
sdl_vcb_bc.sv
sdl_vcb.sv
