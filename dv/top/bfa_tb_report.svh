class bfa_report;
  static int unsigned checks;
  static int unsigned errors;
  static int unsigned min_checks;
  static int unsigned verbosity;
  static string test_name;

  static function void pass();
    checks++;
  endfunction

  // A run that has gone wrong stops after this many errors instead of running into the
  // watchdog, so a broken design fails in seconds
  static int unsigned max_errors = 50;

  // While set, failures are counted in `captured` instead, so a checker can be shown to fire
  static bit capture = 0;
  static int unsigned captured = 0;
  static string last_captured;

  static function void fail(string message);
    if (capture) begin
      captured++;
      last_captured = message;
      return;
    end
    errors++;
    $error("%s", message);
    if (errors >= max_errors) begin
      $display("%s: stopped after %0d errors, %0d checks", test_name, errors, checks);
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  static function void check(bit condition, string message);
    if (condition) checks++;
    else fail(message);
  endfunction

  static function bit holds(bit condition, string message);
    check(condition, message);
    return condition;
  endfunction

  static function void note(string message);
    if (verbosity > 0) $display("[%0t] %s", $time, message);
  endfunction

  static function void figure(string message);
    $display("%s", message);
  endfunction

  // Prints the verdict that the test scripts look for as the last line
  static function bit verdict();
    if (errors == 0 && checks >= min_checks) begin
      $display("%s: %0d checks", test_name, checks);
      $display("TEST PASSED");
      return 1;
    end
    if (errors == 0) $error("%s: only %0d checks ran, %0d needed", test_name, checks, min_checks);
    $display("%s: %0d errors, %0d checks", test_name, errors, checks);
    $display("TEST FAILED");
    return 0;
  endfunction
endclass
