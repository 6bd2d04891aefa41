[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -D SDL_FORMAL -F rtl/sdl.f sdl_fv_mac.sv --top sdl_fv_mac
prep -top sdl_fv_mac

[files]
rtl $SDL_FORMAL_RTL
dv/formal/sdl_fv_mac.sv
