// Unit testbench checks and verdict

package cha_unit_pkg;

  int errors = 0;
  int checks = 0;

  // Count a check and report it if it fails
  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed at %0t: %s", $time, message);
    end
  endfunction

  // Print the verdict line that the regression script reads
  function automatic void report_verdict(string name);
    if (errors == 0) begin
      $display("TEST %s PASSED (%0d checks)", name, checks);
    end else begin
      $display("TEST %s FAILED (%0d of %0d checks)", name, errors, checks);
      $fatal(1, "%s failed", name);
    end
  endfunction

endpackage
