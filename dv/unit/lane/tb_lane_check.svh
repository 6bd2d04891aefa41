  // CHECK COUNTS
  int unsigned passed = 0;
  int unsigned failed = 0;
  string test_name = "setup";

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("FAIL [%s] t=%0t: %s", test_name, $time, what);
    end
  endfunction
