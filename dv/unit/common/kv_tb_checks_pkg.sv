// Test selection, check counts and watchdog of the cache and read master testbenches.
package kv_tb_checks_pkg;

  string  test_name;
  string  test_kind;
  longint cycle = 0;  // advanced by the testbench clock
  tb_unit_pkg::tb_tally tally = new();

  function automatic void check(input bit ok, input string what);
    tally.check(ok, ok ? "" : $sformatf("%s: cycle %0d: %s", test_name, cycle, what));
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

  function automatic void finish_test();
    tally.close(test_name);
  endfunction

  // Fails the test at the cycle given by +watchdog, or at the limit without it.
  task automatic run_watchdog(input longint limit);
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle >= limit);
    $display("%s: %0d passed, %0d failed", test_name, tally.passed, tally.failed + 1);
    $fatal(1, "%s: watchdog after %0d cycles", test_name, cycle);
  endtask

endpackage
