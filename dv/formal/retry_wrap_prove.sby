[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL -D SDL_FORMAL -F rtl/sdl.f sdl_fv_retry.sv --top sdl_fv_retry -G SEQ_BITS=2 -G D_WINDOW=1 -G DESC_ENTRIES=2
prep -top sdl_fv_retry

[files]
rtl $SDL_FORMAL_RTL
dv/formal/sdl_fv_retry.sv
