// ori_cnt_test_enable: with enable off nothing counts. Events at full rate with enable cleared
// (from reset values and from nonzero counts), enable toggled at random every few cycles, then
// enable on again; every register is compared with the model after each phase.
class ori_cnt_test_enable extends ori_cnt_test_base;
  function new(virtual ori_cnt_if vif, ori_cnt_model m);
    super.new("cnt_enable", vif, m);
  endfunction

  virtual task run();
    longint unsigned held;
    en  = 1'b0;
    pct = 100;
    cycles(200);
    quiet();
    check_all("enable off from reset");
    if (total_events() != 0) fail("the model counted with enable off (bench error)");
    en  = 1'b1;
    pct = 50;
    cycles(200);
    en = 1'b0;
    cycles(2);  // the inputs of the cycle in flight were driven with enable on
    held = total_events();
    pct  = 100;
    cycles(200);
    quiet();
    check_all("enable off after counting");
    if (total_events() != held) fail("the model counted with enable off (bench error)");
    pct = 70;
    for (int i = 0; i < 60; i++) begin
      en = $urandom_range(1);
      cycles(1 + $urandom_range(6));
    end
    en = 1'b1;
    quiet();
    check_all("enable toggled");
  endtask
endclass
