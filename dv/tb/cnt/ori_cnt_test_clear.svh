// ori_cnt_test_clear: clear zeroes every counter, also in a cycle with events (those count from
// zero). Clear pulses at random times under events at full and partial rate, a clear while
// frozen (zero, and nothing counts in that cycle), a clear with counting disabled, and a clear
// in a quiet cycle; after each, every register is compared with the model.
class ori_cnt_test_clear extends ori_cnt_test_base;
  function new(virtual ori_cnt_if vif, ori_cnt_model m);
    super.new("cnt_clear", vif, m);
  endfunction

  virtual task run();
    for (int i = 0; i < 6; i++) begin
      pct = (i % 2 == 0) ? 100 : 40;
      cycles(100 + $urandom_range(50));
      clear_pend = 1'b1;  // with events in the same cycle
      cycles(1 + $urandom_range(3));
      check_all_after_quiet($sformatf("clear %0d under %0d%% events", i, pct));
    end
    pct = 100;
    cycles(100);
    frz        = 1'b1;
    clear_pend = 1'b1;
    cycles(20);
    check_all("clear while frozen, events running");
    frz        = 1'b0;
    en         = 1'b0;
    clear_pend = 1'b1;
    cycles(20);
    check_all("clear with counting disabled, events running");
    en = 1'b1;
    cycles(100);
    quiet();
    clear_pend = 1'b1;
    cycles(6);
    check_all("clear in a quiet cycle");
    if (total_events() != 0) fail("the model did not zero on the quiet clear (bench error)");
  endtask
endclass
