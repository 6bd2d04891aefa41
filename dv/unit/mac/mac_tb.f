tb_mac_model.sv
tb_sdl_mac.sv
