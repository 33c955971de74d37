// ori_cnt_test_count: every counter counts its event. Random events on every input at three
// rates with counting enabled; after each phase every register is read and compared with the
// model (counts, latency sums and maxima, NI status, absent parts reading 0).
class ori_cnt_test_count extends ori_cnt_test_base;
  function new(virtual ori_cnt_if vif, ori_cnt_model m);
    super.new("cnt_count", vif, m);
  endfunction

  virtual task run();
    int unsigned rates[3] = '{10, 50, 100};
    foreach (rates[i]) begin
      pct         = rates[i];
      stat_req    = i[0];
      stat_ack    = i[1];
      stat_fenced = 1'b1;
      cycles(400);
      quiet();
      check_all($sformatf("after %0d%% events", rates[i]));
    end
    if (total_events() == 0) fail("no event was counted: the test proves nothing");
    if (m.mi[2] == 0 && m.has_mi) fail("no read latency maximum was recorded");
  endtask
endclass
