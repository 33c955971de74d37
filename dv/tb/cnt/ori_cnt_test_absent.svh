// ori_cnt_test_absent: registers of absent ports, of a position without an NI or MI, and the
// fence count and fenced bit away from an SI read 0 while every input, also of the absent
// parts, carries events. Run on positions with absent ports and parts (test list); the model
// knows presence from the shared port table and the endpoint kind.
class ori_cnt_test_absent extends ori_cnt_test_base;
  function new(virtual ori_cnt_if vif, ori_cnt_model m);
    super.new("cnt_absent", vif, m);
  endfunction

  virtual task run();
    bit          [31:0] got;
    bit                 err;
    int unsigned        absent;
    pct         = 100;
    stat_req    = 1'b1;
    stat_ack    = 1'b1;
    stat_fenced = 1'b1;
    cycles(300);
    quiet();
    check_all("events on every input");
    absent = 0;
    for (int p = 0; p < NumPorts; p++) if (!m.port_en[p]) absent++;
    if (absent == 0 && m.has_ni && m.has_si) begin
      fail("this position has every part: the test proves nothing here");
    end
    // Every absent word reads exactly 0 (check_all compared them with the model's 0 already;
    // this states it directly).
    for (int p = 0; p < NumPorts; p++) begin
      if (m.port_en[p]) continue;
      for (int w = 0; w < 3; w++) begin
        access (1'b0, 'h800 + 16 * p + 4 * w, '0, got, err);
        checks++;
        if (err || got != 0)
          fail($sformatf("absent port %0d word %0d reads 0x%08h err %0b", p, w, got, err));
      end
    end
  endtask
endclass
