sdl_mac_slot.sv
sdl_mac_bw.sv
sdl_mac.sv
