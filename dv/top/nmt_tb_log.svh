// ============================================================================
// nmt_tb_log.svh : testbench check counting and verdict
// ============================================================================
class nmt_tb_log;

  static string       test_name = "";
  static string       seed_name = "";
  static int unsigned checks = 0;
  static int unsigned errors = 0;
  static int unsigned error_limit = 40;

  static function void info(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  static function void error(string message);
    errors++;
    $display("[%0t] ERROR: %s", $time, message);
    if (errors >= error_limit) abort("error limit reached");
  endfunction

  static function void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction

  static function void check_eq(logic [63:0] observed, logic [63:0] expected, string what);
    checks++;
    if (observed !== expected)
      error($sformatf("%s: expected 0x%0h, observed 0x%0h", what, expected, observed));
  endfunction

  static function void check_cycle(longint observed, longint expected, string what);
    checks++;
    if (observed != expected)
      error($sformatf("%s: expected cycle %0d, observed cycle %0d", what, expected, observed));
  endfunction

  // Print the verdict. The run script looks for the PASSED line and the exit
  // code both, so an early $finish elsewhere never reads as a pass.
  static function void finish();
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %s seed %s, %0d checks", test_name, seed_name, checks);
      $finish;
    end else if (errors == 0) begin
      $display("TEST FAILED: %s seed %s made no checks", test_name, seed_name);
      $fatal(1, "no checks");
    end else begin
      $display("TEST FAILED: %s seed %s, %0d of %0d checks failed", test_name, seed_name, errors,
               checks);
      $fatal(1, "test failed");
    end
  endfunction

  static function void abort(string reason);
    errors++;
    $display("[%0t] ERROR: %s", $time, reason);
    $display("TEST FAILED: %s seed %s, stopped: %s", test_name, seed_name, reason);
    $fatal(1, reason);
  endfunction

endclass
