// ori_cnt_test_unmapped: the address decode of 0x800 - 0xBFF. Every word read: mapped words
// answer with their value, every unmapped word answers err; a write to every read-only word
// answers err and changes nothing; misaligned offsets answer err; NI_CTRL reads 0 without err
// and a write of 0 to it is accepted without a fence-clear pulse.
class ori_cnt_test_unmapped extends ori_cnt_test_base;
  function new(virtual ori_cnt_if vif, ori_cnt_model m);
    super.new("cnt_unmapped", vif, m);
  endfunction

  virtual task run();
    bit [31:0] got;
    bit        err;
    pct = 50;
    cycles(300);
    quiet();
    for (int unsigned off = 'h800; off <= 'hBFC; off += 4) check_read(off, "read decode");
    for (int unsigned off = 'h800; off <= 'hBFC; off += 4) begin
      if (off == 'h8A8) continue;
      access (1'b1, off, 32'hA5A5_5A5A, got, err);
      checks++;
      if (err !== ori_cnt_model::write_err(off)) begin
        fail($sformatf(
             "write 0x%03h answers err %0b, the specification %0b",
             off,
             err,
             ori_cnt_model::write_err(
                 off
             )
             ));
      end
    end
    check_all("after the writes to read-only words");
    for (int unsigned off = 'h801; off <= 'h8A8; off += 37) begin
      if (off[1:0] == 2'b00) continue;
      access (1'b0, off, '0, got, err);
      checks++;
      if (err !== 1'b1) fail($sformatf("misaligned read 0x%03h answers without err", off));
      access (1'b1, off, '1, got, err);
      checks++;
      if (err !== 1'b1) fail($sformatf("misaligned write 0x%03h answers without err", off));
    end
    access (1'b1, 'h8A8, 32'h0, got, err);
    checks++;
    if (err) fail("NI_CTRL write of 0 answers err");
    cycles(4);
    if (fence_pulses != 0)
      fail($sformatf("%0d fence-clear pulses without a write of 1", fence_pulses));
  endtask
endclass
