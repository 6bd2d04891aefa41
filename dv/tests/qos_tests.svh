// Scheduler tests: shares, priority, slots and slot cuts, included in sdl_tb_top.
task automatic run_qos_test(output bit found);
  found = 1;
  case (test_name)
    default: found = 0;
  endcase
endtask
