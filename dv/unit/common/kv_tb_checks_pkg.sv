// Check counts, test selection, closing line and watchdog of the cache and read master testbenches.
package kv_tb_checks_pkg;

  string  test_name;
  string  test_kind;
  int     n_pass = 0;
  int     n_fail = 0;
  longint cycle = 0;  // advanced by the testbench clock

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $error("%s: cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  // +test picks the test and +name, which defaults to it, names its results
  function automatic void read_test(input string default_kind);
    if (!$value$plusargs("test=%s", test_kind)) begin
      test_kind = default_kind;
    end
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = test_kind;
    end
  endfunction

  // The test runners read this closing line. A test without a single check fails.
  function automatic void finish_test();
    $display("%s: %0d passed, %0d failed", test_name, n_pass, n_fail);
    if (n_fail != 0 || n_pass == 0) begin
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  endfunction

  // Fails the test at the cycle given by +watchdog, or at the limit without it.
  task automatic run_watchdog(input longint limit);
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle >= limit);
    $display("%s: %0d passed, %0d failed", test_name, n_pass, n_fail + 1);
    $fatal(1, "%s: watchdog after %0d cycles", test_name, cycle);
  endtask

endpackage
