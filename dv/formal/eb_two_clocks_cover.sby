[options]
mode cover
depth 60
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal sdl_fv_edges.v
read_slang --no-synthesis-define -D FORMAL -D SDL_FORMAL -D SDL_FV_TWO_CLOCKS -F rtl/sdl.f sdl_fv_eb.sv --top sdl_fv_eb
prep -top sdl_fv_eb

[files]
rtl $SDL_FORMAL_RTL
dv/formal/sdl_fv_eb.sv
dv/formal/sdl_fv_edges.v
