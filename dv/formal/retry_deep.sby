[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang --no-synthesis-define -D FORMAL -D SDL_FORMAL -F rtl/sdl.f sdl_fv_retry.sv --top sdl_fv_retry
prep -top sdl_fv_retry

[files]
rtl $SDL_FORMAL_RTL
dv/formal/sdl_fv_retry.sv
