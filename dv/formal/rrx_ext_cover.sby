[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -D SDL_FORMAL -F rtl/sdl.f sdl_fv_rrx.sv --top sdl_fv_rrx -G EXTENDED=1
prep -top sdl_fv_rrx

[files]
rtl $SDL_FORMAL_RTL
dv/formal/sdl_fv_rrx.sv
