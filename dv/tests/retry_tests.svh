// Retry layer tests: aimed errors, lost NACK, resend, broadcast and retry timing, included in sdl_tb_top.
task automatic run_retry_test(output bit found);
  found = 1;
  case (test_name)
    default: found = 0;
  endcase
endtask
