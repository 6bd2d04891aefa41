[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -D SDL_FORMAL -F rtl/sdl.f sdl_fv_eb.sv --top sdl_fv_eb
prep -top sdl_fv_eb

[files]
rtl $SDL_FORMAL_RTL
dv/formal/sdl_fv_eb.sv
