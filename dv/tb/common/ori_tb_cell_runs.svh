// ori_tb_cell_runs: the verdict of a common-cell bench that checks several instances at once.
// Each instance's initial block calls run(checker); the bench's main block calls finish(),
// which waits for every run under a watchdog and ends the test: it passes only if every run
// finished with no mismatch and no assertion or $error fired in the simulation.
class ori_tb_cell_runs;
  static int unsigned num_done   = 0;
  static int unsigned num_errors = 0;

  static task run(ori_tb_cell_checker cell_checker);
    cell_checker.run();
    cell_checker.report();
    num_errors += cell_checker.errors;
    num_done++;
  endtask

  static task finish(int unsigned num_runs, string what, int unsigned timeout_ns);
    fork
      begin
        while (num_done < num_runs) #(10ns);
      end
      begin
        #(timeout_ns * 1ns);
        $error("watchdog: %s did not finish within %0d ns", what, timeout_ns);
      end
    join_any
    ori_tb_finish(num_errors + (num_runs - num_done));
  endtask
endclass
