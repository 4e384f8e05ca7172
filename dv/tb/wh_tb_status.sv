// wh_tb_status: the verdict of a test. Every checker reports its first failure with
// fail(); the first message is the one the test prints. `ended` is triggered on a
// failure and when the program under test writes the test finisher, so that a test
// waits on one event for either outcome.
class wh_tb_status;
  bit    failed;
  string msg;
  bit    finished;    // the run reached its end (finisher retired, or the test's own end)
  event  ended;
  int    n_fail_calls;
  // A check that expects a failure (the scoreboard's corruption check) sets quiet so
  // that the expected message is not printed as if it were the test's verdict.
  bit    quiet;

  function new();
    clear();
  endfunction

  function void clear();
    failed = 1'b0;
    msg = "";
    finished = 1'b0;
    n_fail_calls = 0;
    quiet = 1'b0;
  endfunction

  function void fail(string m);
    n_fail_calls++;
    if (failed) return;
    failed = 1'b1;
    msg = m;
    if (!quiet) $display("tb: FAILURE: %s", m);
    ->ended;
  endfunction

  function void finish();
    if (finished) return;
    finished = 1'b1;
    ->ended;
  endfunction

  function bit done();
    return failed || finished;
  endfunction
endclass
