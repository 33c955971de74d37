// ori_axi_manager: AXI4 manager agent on an ori_axi_if. Tests queue transactions with send()
// (or build them with rand_burst()); the agent drives AW, W and AR with random valid gaps,
// keeps at most max_outstanding transactions in flight, takes B and R with random ready and
// matches them, per AXI ID and direction, to the oldest outstanding transaction. Finished
// transactions go to done_q. Write beats follow the AW order; with w_before_aw a burst's beats
// may be presented before its AW is accepted (otherwise only after it).
// Protocol violations seen on B and R (response for an ID with nothing outstanding, RLAST
// misplaced, more beats than len + 1) are counted in errors and reported with $error.
// AXI5, on every interface (one without the extensions ignores the fields): WPOISON of each
// beat from the item's wpoison, WDATACHK and AxADDRCHK as correct odd parity of the lanes and
// address bytes (every lane whatever the strobes), with the check bits of the item's
// wchk_flip (per beat) and addrchk_flip flipped on request. With axi5 (set by the environment
// for an interface with the extensions) RPOISON of every R beat is recorded in the item. The
// check of the RDATACHK that the fabric drives is the monitor's (ori_axi_monitor).
// One step per rising clock edge: the handshakes of the ending cycle are taken from the values
// sampled at the edge, then the next cycle's values are driven with nonblocking assignments.
class ori_axi_manager;

  string name;
  virtual ori_axi_if vif;
  // Widths of the configuration
  int unsigned addr_w;
  int unsigned data_w;
  int unsigned id_w;
  int unsigned user_w;
  // Knobs: percent chance per cycle to present a pending item or to be ready
  int unsigned aw_valid_pct;
  int unsigned w_valid_pct;
  int unsigned ar_valid_pct;
  int unsigned b_ready_pct;
  int unsigned r_ready_pct;
  int unsigned max_outstanding;
  bit w_before_aw;
  // Random burst generation (rand_burst)
  bit gen_illegal;  // emit only illegal bursts
  int unsigned id_max;  // IDs 0..id_max
  bit [63:0] addr_base[$];  // address windows to pick from
  bit [63:0] addr_span[$];
  int unsigned partial_pct;  // percent of writes with partial strobes
  int unsigned narrow_pct;  // percent of bursts narrower than the bus
  // State
  ori_axi_item wr_pend[$];  // waiting for AW
  ori_axi_item rd_pend[$];  // waiting for AR
  ori_axi_item w_q[$];  // writes whose beats are still to be sent
  ori_axi_item wr_os[int][$];  // AW presented, B outstanding, per ID
  ori_axi_item rd_os[int][$];  // AR presented, R outstanding, per ID
  ori_axi_item done_q[$];
  ori_axi_item aw_acc_q[$];  // AW handshakes in order, when record_acc is set
  ori_axi_item ar_acc_q[$];  // AR handshakes in order, when record_acc is set
  bit record_acc;
  ori_axi_item cur_aw;
  ori_axi_item cur_ar;
  int unsigned w_beat;  // next beat of w_q[0]
  bit w_presenting;
  int unsigned outstanding;
  int unsigned serial;
  int unsigned errors;
  int unsigned n_done;
  bit stopped;
  bit axi5;  // the interface carries the AXI5 extensions

  function new(string name, virtual ori_axi_if vif, int unsigned addr_w, int unsigned data_w,
               int unsigned id_w, int unsigned user_w);
    this.name       = name;
    this.vif        = vif;
    this.addr_w     = addr_w;
    this.data_w     = data_w;
    this.id_w       = id_w;
    this.user_w     = user_w;
    aw_valid_pct    = 100;
    w_valid_pct     = 100;
    ar_valid_pct    = 100;
    b_ready_pct     = 100;
    r_ready_pct     = 100;
    max_outstanding = 16;
    w_before_aw     = 1'b0;
    gen_illegal     = 1'b0;
    id_max          = (id_w >= 4) ? 15 : (1 << id_w) - 1;
    partial_pct     = 30;
    record_acc      = 1'b0;
    narrow_pct      = 30;
    addr_base.push_back(64'h0);
    addr_span.push_back(64'h1_0000);
    axi5 = 1'b0;
    clear();
  endfunction

  // Drops every queued and outstanding transaction (after a reset of the port).
  function void clear();
    wr_pend.delete();
    rd_pend.delete();
    w_q.delete();
    wr_os.delete();
    rd_os.delete();
    aw_acc_q.delete();
    ar_acc_q.delete();
    cur_aw       = null;
    cur_ar       = null;
    w_beat       = 0;
    w_presenting = 1'b0;
    outstanding  = 0;
    stopped      = 1'b0;
  endfunction

  function int unsigned strb_w();
    return data_w / 8;
  endfunction

  function int unsigned max_size();
    return $clog2(data_w / 8);
  endfunction

  function bit idle();
    return wr_pend.size() == 0 && rd_pend.size() == 0 && w_q.size() == 0 && outstanding == 0 &&
        cur_aw == null && cur_ar == null;
  endfunction

  // Queues a transaction. A write without beats gets them filled (random data, full strobes of
  // its lanes, WLAST on beat len).
  function void send(ori_axi_item it);
    it.serial = serial++;
    if (it.is_write) begin
      if (it.wdata.size() == 0) fill_beats(it, 0);
      wr_pend.push_back(it);
      if (w_before_aw) w_q.push_back(it);
    end else begin
      rd_pend.push_back(it);
    end
  endfunction

  // Fills the write beats: random data; strobes = the beat's lanes, with random holes when
  // partial is set; WLAST on beat len.
  function void fill_beats(ori_axi_item it, bit partial);
    bit [MaxStrbW-1:0] lanes;
    it.wdata.delete();
    it.wstrb.delete();
    it.wuser.delete();
    for (int unsigned n = 0; n <= int'(it.len); n++) begin
      lanes = (it.len > 15) ? {MaxStrbW{1'b1}} :
          ori_axi_burst::lane_mask(it.addr, it.len, it.size, it.burst, n, strb_w());
      if (it.size > max_size()) lanes = {MaxStrbW{1'b1}};
      lanes &= (MaxStrbW'(1) << strb_w()) - 1;
      if (partial) lanes &= MaxStrbW'({$urandom(), $urandom(), $urandom(), $urandom()});
      it.wdata.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      it.wstrb.push_back(lanes);
      it.wuser.push_back(MaxUserW'($urandom()));
    end
    it.w_beats = it.len + 1;
    // AXI5 poison and check-bit errors are set by a test after the fill.
    it.wpoison.delete();
    it.wchk_flip.delete();
  endfunction

  function bit [63:0] pick_addr();
    int unsigned k;
    k = $urandom_range(addr_base.size() - 1);
    return addr_base[k] + ({$urandom(), $urandom()} % addr_span[k]);
  endfunction

  // A random legal burst (or, with gen_illegal, one that breaks exactly one legality rule):
  // any length 1..16, INCR, WRAP or FIXED, any size up to the bus width, random ID and fields.
  virtual function ori_axi_item rand_burst(bit is_write);
    ori_axi_item        it;
    bit          [63:0] bytes;
    bit          [63:0] page_end;
    it = new();
    it.is_write = is_write;
    it.id = MaxIdW'($urandom_range(id_max));
    it.lock = 1'b0;
    it.cache = 4'($urandom());
    it.prot = 3'($urandom());
    it.qos = 4'($urandom());
    it.region = 4'($urandom());
    it.user = MaxUserW'($urandom()) & ((MaxUserW'(1) << user_w) - 1);
    it.burst = 2'($urandom_range(2));
    it.size = ($urandom_range(99) < narrow_pct) ? 3'($urandom_range(max_size())) : 3'(max_size());
    bytes = 64'(1) << it.size;
    if (it.burst == ori_pkg::AxiBurstWrap) it.len = 8'((2 << $urandom_range(3)) - 1);
    else it.len = 8'($urandom_range(15));
    it.addr = pick_addr() & ((64'(1) << addr_w) - 1);
    if (it.burst == ori_pkg::AxiBurstWrap) it.addr &= ~(bytes - 1);
    if (it.burst == ori_pkg::AxiBurstIncr) begin
      // Keep the burst inside its 4 KiB page: move the start down when it would cross.
      page_end = (it.addr | 64'hFFF) + 1;
      if ((it.addr & ~(bytes - 1)) + bytes * 64'(it.len + 1) > page_end) begin
        it.addr = page_end - bytes * 64'(it.len + 1);
      end
    end
    if (gen_illegal) make_illegal(it);
    if (is_write) fill_beats(it, $urandom_range(99) < partial_pct);
    return it;
  endfunction

  // Breaks one legality rule of the specification, chosen at random.
  function void make_illegal(ori_axi_item it);
    bit [63:0] bytes;
    case ($urandom_range(
        4
    ))
      0: begin  // AxLEN above 15
        it.len = 8'($urandom_range(255, 16));
        if (it.burst == ori_pkg::AxiBurstWrap) it.burst = ori_pkg::AxiBurstIncr;
        it.addr &= ~64'hFFF;
        it.size = 3'($urandom_range(max_size()));
        if ((64'(1) << it.size) * 64'(it.len + 1) > 64'h1000) it.burst = ori_pkg::AxiBurstFixed;
      end
      1: begin  // WRAP of a length other than 2, 4, 8, 16
        it.burst = ori_pkg::AxiBurstWrap;
        do it.len = 8'($urandom_range(15)); while (it.len inside {1, 3, 7, 15});
        it.addr &= ~((64'(1) << it.size) - 1);
      end
      2: begin  // size above the bus width
        if (max_size() < 7) it.size = 3'($urandom_range(7, max_size() + 1));
        else it.burst = 2'b11;
        if (it.burst == ori_pkg::AxiBurstIncr) it.burst = ori_pkg::AxiBurstFixed;
      end
      3: begin  // INCR crossing a 4 KiB boundary
        it.burst = ori_pkg::AxiBurstIncr;
        if (it.len == 0) it.len = 8'($urandom_range(15, 1));
        bytes   = 64'(1) << it.size;
        it.addr = (it.addr | 64'hFFF) + 1 - bytes * 64'($urandom_range(int'(it.len), 1));
      end
      default: begin  // WRAP start not aligned to the size
        it.burst = ori_pkg::AxiBurstWrap;
        it.len   = 8'((2 << $urandom_range(3)) - 1);
        if (it.size == 0) it.size = 3'($urandom_range(max_size(), 1));
        it.addr = (it.addr & ~((64'(1) << it.size) - 1)) |
            64'($urandom_range((1 << it.size) - 1, 1));
      end
    endcase
  endfunction

  function bit chance(int unsigned pct);
    return (pct >= 100) || ($urandom_range(99) < pct);
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk_i);
      clock_edge();
    end
  endtask

  // The work of one rising clock edge: idle while in reset, else one step. run() calls it at
  // every edge; a bench may call it from a process of its own at the same edges instead (after
  // drive_idle() once), e.g. from a module, whose wait on the clock is cheaper than the wait of
  // a class process on a virtual interface.
  function void clock_edge();
    if (!vif.rst_ni) drive_idle();
    else step();
  endfunction

  function void drive_idle();
    vif.aw_valid <= 1'b0;
    vif.w_valid  <= 1'b0;
    vif.ar_valid <= 1'b0;
    vif.b_ready  <= 1'b0;
    vif.r_ready  <= 1'b0;
    vif.w_last   <= 1'b0;
    vif.w_poison <= '0;
  endfunction

  function void step();
    sample_aw();
    sample_w();
    sample_ar();
    sample_b();
    sample_r();
    if (stopped) begin
      drive_idle();
      return;
    end
    drive_aw();
    drive_w();
    drive_ar();
    vif.b_ready <= chance(b_ready_pct);
    vif.r_ready <= chance(r_ready_pct);
  endfunction

  function void sample_aw();
    if (cur_aw != null && vif.aw_valid && vif.aw_ready) begin
      cur_aw.addr_done = 1'b1;
      cur_aw.t_addr    = vif.cycle;
      if (record_acc) aw_acc_q.push_back(cur_aw);
      if (!w_before_aw) w_q.push_back(cur_aw);
      cur_aw = null;
    end
  endfunction

  function void sample_ar();
    if (cur_ar != null && vif.ar_valid && vif.ar_ready) begin
      cur_ar.addr_done = 1'b1;
      cur_ar.t_addr    = vif.cycle;
      if (record_acc) ar_acc_q.push_back(cur_ar);
      cur_ar = null;
    end
  endfunction

  function void sample_w();
    if (w_presenting && vif.w_valid && vif.w_ready) begin
      w_beat++;
      if (w_beat == w_q[0].w_beats) begin
        w_q[0].w_done = 1'b1;
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end
  endfunction

  function void sample_b();
    ori_axi_item it;
    int          id;
    if (!(vif.b_valid && vif.b_ready)) return;
    id = int'(vif.b_id);
    if (!wr_os.exists(id) || wr_os[id].size() == 0) begin
      $error("%s: B for ID %0h with no write outstanding", name, id);
      errors++;
      return;
    end
    it = wr_os[id].pop_front();
    if (!it.w_done) begin
      $error("%s: B for %s before its last W beat", name, it.sprint());
      errors++;
    end
    it.resp.push_back(vif.b_resp);
    it.buser   = vif.b_user;
    it.t_first = vif.cycle;
    finish(it);
  endfunction

  function void sample_r();
    ori_axi_item it;
    int          id;
    if (!(vif.r_valid && vif.r_ready)) return;
    id = int'(vif.r_id);
    if (!rd_os.exists(id) || rd_os[id].size() == 0) begin
      $error("%s: R beat for ID %0h with no read outstanding", name, id);
      errors++;
      return;
    end
    it = rd_os[id][0];
    if (it.rdata.size() == 0) it.t_first = vif.cycle;
    it.rdata.push_back(vif.r_data);
    it.resp.push_back(vif.r_resp);
    it.rlast.push_back(vif.r_last);
    it.ruser.push_back(vif.r_user);
    it.rpoison.push_back(axi5 ? vif.r_poison : '0);
    if (vif.r_last != (it.rdata.size() == it.beats())) begin
      $error("%s: RLAST=%0d on beat %0d of %s", name, vif.r_last, it.rdata.size(), it.sprint());
      errors++;
    end
    if (vif.r_last || it.rdata.size() >= it.beats()) begin
      void'(rd_os[id].pop_front());
      finish(it);
    end
  endfunction

  function void finish(ori_axi_item it);
    it.done   = 1'b1;
    it.t_done = vif.cycle;
    outstanding--;
    n_done++;
    done_q.push_back(it);
  endfunction

  function void drive_aw();
    ori_axi_item it;
    if (cur_aw == null && wr_pend.size() > 0 && outstanding < max_outstanding && chance(
            aw_valid_pct
        )) begin
      cur_aw = wr_pend.pop_front();
      outstanding++;
      wr_os[int'(cur_aw.id)].push_back(cur_aw);
    end
    it = cur_aw;
    vif.aw_valid <= (it != null);
    if (it == null) return;
    vif.aw_id      <= it.id;
    vif.aw_addr    <= it.addr;
    vif.aw_len     <= it.len;
    vif.aw_size    <= it.size;
    vif.aw_burst   <= it.burst;
    vif.aw_lock    <= it.lock;
    vif.aw_cache   <= it.cache;
    vif.aw_prot    <= it.prot;
    vif.aw_qos     <= it.qos;
    vif.aw_region  <= it.region;
    vif.aw_user    <= it.user;
    vif.aw_addrchk <= ori_axi5::addr_chk(it.addr, addr_w) ^ it.addrchk_flip;
  endfunction

  function void drive_ar();
    ori_axi_item it;
    if (cur_ar == null && rd_pend.size() > 0 && outstanding < max_outstanding && chance(
            ar_valid_pct
        )) begin
      cur_ar = rd_pend.pop_front();
      outstanding++;
      rd_os[int'(cur_ar.id)].push_back(cur_ar);
    end
    it = cur_ar;
    vif.ar_valid <= (it != null);
    if (it == null) return;
    vif.ar_id      <= it.id;
    vif.ar_addr    <= it.addr;
    vif.ar_len     <= it.len;
    vif.ar_size    <= it.size;
    vif.ar_burst   <= it.burst;
    vif.ar_lock    <= it.lock;
    vif.ar_cache   <= it.cache;
    vif.ar_prot    <= it.prot;
    vif.ar_qos     <= it.qos;
    vif.ar_region  <= it.region;
    vif.ar_user    <= it.user;
    vif.ar_addrchk <= ori_axi5::addr_chk(it.addr, addr_w) ^ it.addrchk_flip;
  endfunction

  // A beat once presented stays until taken; a new beat is presented with w_valid_pct.
  function void drive_w();
    ori_axi_item it;
    if (!(w_presenting && vif.w_valid && !vif.w_ready)) begin
      w_presenting = (w_q.size() > 0) && chance(w_valid_pct);
    end
    vif.w_valid <= w_presenting;
    if (!w_presenting) return;
    it = w_q[0];
    vif.w_data <= (w_beat < it.wdata.size()) ? it.wdata[w_beat] : '0;
    vif.w_strb <= (w_beat < it.wstrb.size()) ? it.wstrb[w_beat] : '0;
    vif.w_user <= (w_beat < it.wuser.size()) ? it.wuser[w_beat] : '0;
    vif.w_last <= (w_beat + 1 == it.w_beats);
    vif.w_poison <= (w_beat < it.wpoison.size()) ? it.wpoison[w_beat] : '0;
    vif.w_datachk <= ori_axi5::data_chk(
        (w_beat < it.wdata.size()) ? it.wdata[w_beat] : '0, strb_w()
    ) ^ ((w_beat < it.wchk_flip.size()) ? it.wchk_flip[w_beat] : '0);
  endfunction

endclass
