// ori_tb_util_pkg: end-of-test verdict and watchdog shared by the benches.
package ori_tb_util_pkg;

  // Number of $error messages and failed assertions so far (dv/tb/common/ori_tb_error_count.cpp).
  import "DPI-C" function int ori_tb_error_count();

  // Prints the verdict and ends the simulation. checker_errors counts the bench's own
  // mismatches; an assertion that failed in the design also fails the test.
  task automatic ori_tb_finish(int unsigned checker_errors);
    int sim_errors;
    sim_errors = ori_tb_error_count();
    if (checker_errors == 0 && sim_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d bench mismatches, %0d errors and failed assertions in the simulation",
               checker_errors, sim_errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // Ends a hung run: after limit of simulation time (a bench passes its cycle limit times its
  // clock period), an error and TEST FAILED. Called from an initial block of the bench top.
  task automatic ori_tb_watchdog(realtime limit);
    #(limit);
    $error("watchdog: no end after %0.0f ns", limit / 1ns);
    $display("TEST FAILED");
    $finish;
  endtask

endpackage
