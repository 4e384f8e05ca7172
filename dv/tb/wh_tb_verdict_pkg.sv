// wh_tb_verdict_pkg: the passing verdict of every bench. A bench whose own checks found
// no failure calls test_passed() where it ends: it prints TEST PASSED only when the
// simulator counted no failed assertion and no $error report in the whole run (the
// bound checkers report with $error; wh_tb_error_count of wh_tb_verdict.cpp reads the
// count), whatever the run's error limit (+verilator+error+limit+N: the limit only sets
// after how many reports the run stops). Otherwise it prints TEST FAILED with the count
// and ends the run with $fatal (non-zero exit status). The caller ends a passing run with
// $finish as before. A bench's own failure keeps its own TEST FAILED line.
package wh_tb_verdict_pkg;

  // Failed assertions and $error reports of the run so far (Verilator's error count)
  import "DPI-C" function int wh_tb_error_count();

  function automatic void test_passed();
    int n_errors;
    n_errors = wh_tb_error_count();
    if (n_errors != 0) begin
      $display("TEST FAILED: %0d failed assertions or $error reports (the %%Error lines above)",
               n_errors);
      $fatal(1);
    end
    $display("TEST PASSED");
  endfunction

endpackage
