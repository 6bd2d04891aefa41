# Hold repair may insert buffers up to 40 % of the block's instances, against the stock 20 %.
# The inputs of sdl_vcb (broadcast request, packet beats) reach about 1,200 registers, each
# needing about 200 ps of hold delay once the clock tree is built, which passes the stock cap.
if {[info procs sdl_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper sdl_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    sdl_stock_repair_timing_helper -max_buffer_percent 40 {*}$args
  }
}
