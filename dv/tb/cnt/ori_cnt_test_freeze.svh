// ori_cnt_test_freeze: freeze holds every counter. Events run at full rate while freeze is set;
// every register is read twice during the freeze, with the events still running, and must
// equal the model (which holds) both times; counting resumes after the freeze. NI_STATUS
// follows its input during the freeze.
class ori_cnt_test_freeze extends ori_cnt_test_base;
  function new(virtual ori_cnt_if vif, ori_cnt_model m);
    super.new("cnt_freeze", vif, m);
  endfunction

  virtual task run();
    longint unsigned held;
    pct = 60;
    cycles(300);
    frz = 1'b1;
    cycles(4);
    held = total_events();
    check_all("frozen, first pass");
    stat_req = 1'b1;
    stat_ack = 1'b1;
    check_all("frozen, second pass");
    if (total_events() != held) fail("the model counted while frozen (bench error)");
    // freeze overrides enable; freeze with enable off holds too
    en = 1'b0;
    cycles(50);
    en = 1'b1;
    check_all("frozen, enable toggled");
    frz = 1'b0;
    cycles(200);
    quiet();
    check_all("after the freeze");
    if (total_events() == held) fail("nothing counted after the freeze");
  endtask
endclass
