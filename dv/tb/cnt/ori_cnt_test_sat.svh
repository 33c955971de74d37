// ori_cnt_test_sat: saturation at 0xFFFFFFFF. The latency sums add 0xFFFF per completion, so
// 65,536 completions give 0xFFFF0000, 65,537 exactly 0xFFFFFFFF, and every further one (also
// of latency 1) leaves it there until a clear; the completion counts keep counting below their
// limit. The one-increment counters would need 2^32 events and are not driven to saturation
// here (their accumulator is the same ori_cnt_acc, but that is not a check of them).
class ori_cnt_test_sat extends ori_cnt_test_base;
  function new(virtual ori_cnt_if vif, ori_cnt_model m);
    super.new("cnt_sat", vif, m);
  endfunction

  task automatic expect_word(int unsigned off, bit [31:0] exp, string tag);
    bit [31:0] got;
    bit        err;
    access (1'b0, off, '0, got, err);
    checks++;
    if (err || got !== exp)
      fail($sformatf("%s: 0x%03h reads 0x%08h err %0b, expected 0x%08h", tag, off, got, err, exp));
  endtask

  virtual task run();
    if (!m.has_mi) begin
      fail("the saturation test needs an MI (latency sums)");
      return;
    end
    lat_fixed = 'hFFFF;
    mi_left   = 65536;
    wait (mi_left == 0);
    cycles(6);
    expect_word('h884, 32'hFFFF_0000, "65536 x 0xFFFF");
    expect_word('h890, 32'hFFFF_0000, "65536 x 0xFFFF (write)");
    expect_word('h880, 32'd65536, "65536 reads");
    mi_left = 1;
    wait (mi_left == 0);
    cycles(6);
    expect_word('h884, 32'hFFFF_FFFF, "65537 x 0xFFFF: exactly all ones");
    mi_left = 1;
    wait (mi_left == 0);
    cycles(6);
    expect_word('h884, 32'hFFFF_FFFF, "65538 x 0xFFFF: saturated");
    expect_word('h890, 32'hFFFF_FFFF, "65538 x 0xFFFF (write): saturated");
    lat_fixed = 1;
    mi_left   = 20;
    wait (mi_left == 0);
    cycles(6);
    expect_word('h884, 32'hFFFF_FFFF, "saturated sum does not wrap");
    expect_word('h888, 32'h0000_FFFF, "LAT_MAX 0xFFFF");
    expect_word('h880, 32'd65558, "count below its limit keeps counting");
    check_all("saturated");
    clear_pend = 1'b1;
    cycles(6);
    check_all("after clear");
    expect_word('h884, 32'h0, "clear leaves saturation");
    mi_left = 3;
    wait (mi_left == 0);
    cycles(6);
    expect_word('h884, 32'd3, "counts again after the clear");
  endtask
endclass
