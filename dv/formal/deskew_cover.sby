[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -D SDL_FORMAL -F rtl/sdl.f sdl_fv_deskew.sv --top sdl_fv_deskew
prep -top sdl_fv_deskew

[files]
rtl $SDL_FORMAL_RTL
dv/formal/sdl_fv_deskew.sv
