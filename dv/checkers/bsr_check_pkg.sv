// Checker failure reports

package bsr_check_pkg;

  // Failures that a checker test provokes on purpose
  int unsigned expected_failures = 0;
  int unsigned caught_failures = 0;

  // Report a failed check. A checker test sets expected_failures before it
  // breaks a rule on purpose, so that the failure is counted instead of
  // failing the run.
  function automatic void fail(string message);
    if (expected_failures != 0) begin
      expected_failures--;
      caught_failures++;
      $display("expected failure: %s", message);
    end else begin
      $error("%s", message);
    end
  endfunction

endpackage
