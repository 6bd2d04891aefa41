// Register, counter, interrupt and reset tests, included in sdl_tb_top.
task automatic run_mgmt_test(output bit found);
  found = 1;
  case (test_name)
    default: found = 0;
  endcase
endtask
