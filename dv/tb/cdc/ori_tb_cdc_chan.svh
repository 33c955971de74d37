// ori_tb_cdc_chan: source, destination and scoreboard of one valid/ready channel through a
// clock crossing. The source offers random beats (a sequence number in the low bits, random
// above) and holds each until it is taken; the destination takes beats at a random rate.
// Checks, from the AXI valid/ready rules and the FIFO semantics of the crossing: beats come
// out once each and in order; dst valid is never high with no beat in flight (no spurious
// beat, also after a reset) and, once high, stays high with the same data until taken; dst
// valid is low while the test marks the destination quiet. Each side is driven and sampled
// Skew after its own rising edge; a handshake is decided at the next rising edge.
class ori_tb_cdc_chan #(
    int unsigned Width = 8
) extends ori_tb_cdc_chan_base;
  localparam realtime Skew = 50ps;
  localparam int unsigned SeqW = (Width < 16) ? Width : 16;

  typedef logic [Width-1:0] data_t;

  virtual ori_tb_cdc_chan_if #(Width) vif;
  data_t                              sb             [$];
  bit                                 src_valid_q;
  data_t                              src_data_q;
  bit                                 src_ready_seen;
  bit                                 dst_valid_seen;
  data_t                              dst_data_seen;
  bit                                 dst_ready_q;
  int unsigned                        seq;

  function new(virtual ori_tb_cdc_chan_if #(Width) bench_if, string name);
    super.new(name);
    vif            = bench_if;
    src_valid_q    = 1'b0;
    src_data_q     = '0;
    src_ready_seen = 1'b0;
    dst_valid_seen = 1'b0;
    dst_data_seen  = '0;
    dst_ready_q    = 1'b0;
    seq            = 0;
  endfunction

  virtual function int unsigned outstanding();
    return sb.size();
  endfunction

  virtual function bit src_pending();
    return src_valid_q;
  endfunction

  virtual function bit src_owes();
    return must_offer();
  endfunction

  // Forgets every beat in flight and the beat offered (the crossing and the source were reset).
  virtual function void flush();
    sb.delete();
    num_offered    = num_src_hs;
    src_valid_q    = 1'b0;
    src_ready_seen = 1'b0;
    dst_valid_seen = 1'b0;
  endfunction

  virtual function logic dst_valid_now();
    return vif.dst_valid;
  endfunction

  // The source may start a new beat.
  virtual function bit may_offer();
    return num_offered < offer_limit;
  endfunction

  // The source owes a beat whether or not src_on is set (the AW of a W burst started).
  virtual function bit must_offer();
    return num_offered < owed_limit;
  endfunction

  virtual function data_t new_beat();
    data_t beat;
    num_offered++;
    for (int unsigned i = 0; i < Width; i += 32) begin
      beat = (beat << 32) | data_t'($urandom);
    end
    beat[SeqW-1:0] = SeqW'(seq);
    seq++;
    return beat;
  endfunction

  task automatic src_proc();
    bit hs;
    forever begin
      @(posedge vif.src_clk);
      hs = !src_quiet && src_valid_q && src_ready_seen;
      if (hs) begin
        num_src_hs++;
        src_taken(src_data_q);
        sb.push_back(src_data_q);
        if (trace)
          $display("TRACE %s %0t in %h (%0d in flight)", tag, $time, src_data_q, sb.size());
      end else if (!src_quiet && src_valid_q) begin
        num_src_stall++;
      end
      #(Skew);
      if (!src_quiet && $isunknown(vif.src_ready)) fail("ready unknown at the source");
      src_ready_seen = (vif.src_ready === 1'b1);
      if (src_quiet) begin
        src_valid_q = 1'b0;
      end else if (!src_valid_q || hs) begin
        src_valid_q = 1'b0;
        if (((src_on && may_offer()) || must_offer()) && $urandom_range(99) < src_pct) begin
          src_valid_q = 1'b1;
          src_data_q  = new_beat();
        end
      end
      vif.src_valid = src_valid_q;
      vif.src_data  = src_valid_q ? src_data_q : data_t'($urandom);
    end
  endtask

  task automatic dst_proc();
    bit    hs;
    data_t expected;
    forever begin
      @(posedge vif.dst_clk);
      hs = dst_valid_seen && dst_ready_q;
      if (hs) begin
        num_beats++;
        if (trace) $display("TRACE %s %0t out %h", tag, $time, dst_data_seen);
        if (sb.size() == 0) begin
          fail($sformatf("beat %h out with none in flight (spurious or duplicated)", dst_data_seen
               ));
        end else begin
          expected = sb.pop_front();
          if (dst_data_seen !== expected) begin
            fail($sformatf(
                 "beat %h out, expected %h (lost, reordered or corrupted)", dst_data_seen, expected
                 ));
          end
        end
      end else if (dst_valid_seen) begin
        num_dst_stall++;
      end
      #(Skew);
      if ($isunknown(vif.dst_valid)) begin
        if (!dst_quiet) fail("valid unknown at the destination");
      end else if (vif.dst_valid && (dst_quiet || sb.size() == 0)) begin
        fail($sformatf(
             "valid high with %0d beats in flight%s, data %h",
             sb.size(),
             dst_quiet ? " in a reset window" : "",
             vif.dst_data
             ));
      end else if (vif.dst_valid && $isunknown(vif.dst_data)) begin
        fail("data unknown while valid is high");
      end
      if (dst_valid_seen && !hs) begin
        if (vif.dst_valid !== 1'b1) begin
          fail("valid fell before the beat was taken");
        end else if (vif.dst_data !== dst_data_seen) begin
          fail($sformatf("data changed from %h to %h while stalled", dst_data_seen, vif.dst_data));
        end
      end
      dst_valid_seen = (vif.dst_valid === 1'b1);
      dst_data_seen  = vif.dst_data;
      dst_ready_q    = ($urandom_range(99) < dst_pct);
      vif.dst_ready  = dst_ready_q;
    end
  endtask

  // Called at each source handshake.
  virtual function void src_taken(data_t beat);
  endfunction

  virtual task start();
    vif.src_valid = 1'b0;
    vif.src_data  = '0;
    vif.dst_ready = 1'b0;
    fork
      src_proc();
      dst_proc();
    join_none
  endtask
endclass
