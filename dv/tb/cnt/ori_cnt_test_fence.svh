// ori_cnt_test_fence: NI_CTRL bit 0 written as 1 gives exactly one one-cycle pulse of
// ni_fence_clear_o at an SI, and none elsewhere (the write is accepted there); a write of 0 or
// of other bits gives none; NI_CTRL reads 0; NI_STATUS and NI_FENCED_CNT follow the SI's
// state and fenced-request pulses.
class ori_cnt_test_fence extends ori_cnt_test_base;
  function new(virtual ori_cnt_if vif, ori_cnt_model m);
    super.new("cnt_fence", vif, m);
  endfunction

  virtual task run();
    bit          [31:0] got;
    bit                 err;
    int unsigned        want;
    want        = 0;
    stat_fenced = 1'b1;
    pct         = 30;
    cycles(200);
    quiet();
    check_all("fenced, with fenced requests");
    for (int i = 0; i < 5; i++) begin
      bit [31:0] v;
      v = (i % 2 == 0) ? 32'h1 : 32'hFFFF_FFFE;
      access (1'b1, 'h8A8, v, got, err);
      checks++;
      if (err) fail($sformatf("NI_CTRL write 0x%08h answers err", v));
      if (m.has_si && v[0]) want++;
      cycles(4);
      if (fence_pulses != want) begin
        fail($sformatf(
             "after NI_CTRL write %0d (0x%08h): %0d pulses, expected %0d", i, v, fence_pulses, want
             ));
        fence_pulses = want;
      end
    end
    // back-to-back writes give one pulse each
    for (int i = 0; i < 3; i++) access (1'b1, 'h8A8, 32'h1, got, err);
    if (m.has_si) want += 3;
    cycles(4);
    if (fence_pulses != want)
      fail($sformatf("three writes: %0d pulses in all, expected %0d", fence_pulses, want));
    stat_fenced = 1'b0;
    cycles(6);
    check_all("fence released");
    if (m.has_si && want == 0) fail("no pulse expected at an SI: the test proves nothing");
  endtask
endclass
