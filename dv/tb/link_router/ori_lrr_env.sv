// ori_lrr_env: environment of the router link-retry bench. Per present input port an
// ori_lr_source (traffic to destinations the reference model routes from that input, granted
// on the bench sender's credit_avail_o, offered in the grant cycle: lookahead 1); per present
// output port an ori_lr_sink (the next router's or NI's buffer, random holds); the router
// bench's scoreboard (ori_router_sb: each flit once, unchanged, on the model's output port,
// packets contiguous per output VC, in order per input VC; any router error event is
// unexpected). Two phases per cycle: at the falling edge the grants, offers, buffer
// departures and wire flips of the cycle are driven (the link registers of the cycle are
// visible then, so a flip can target a word that carries a flit sent for the first time);
// at the rising edge the accepted flits and the events of the cycle are taken.
//   request(p, kind, mask)  one flip on input link p: kind 0 forward control codeword,
//                           1 header codeword, 2 payload codeword (each on the next flit sent
//                           for the first time), 3 backward codeword (next cycle)
//   fwd_pct, bwd_pct        random flips on every link, both directions (inputs and outputs)
class ori_lrr_env;
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  virtual ori_lrr_if                         vif;
  ori_tb_flit_pkg::tb_cfg_t                  c;
  int unsigned                               cfg_idx;
  int unsigned                               router;
  logic                       [NumPorts-1:0] port_en;
  ori_lr_source                              src          [NumPorts];
  ori_lr_sink                                snk          [NumPorts];
  ori_router_sb                              sb;
  ori_tb_flit_pkg::flit_vec_t                outq         [NumPorts] [NumVc] [$];
  int                                        dsts         [NumPorts] [    $];
  int                                        req_kind     [NumPorts];
  ori_tb_flit_pkg::cw_vec_t                  req_mask     [NumPorts];
  int unsigned                               fwd_pct;
  int unsigned                               bwd_pct;
  int unsigned                               pkt_pct;
  longint unsigned                           rtr_rx_evt   [NumPorts] [    8];
  longint unsigned                           rtr_tx_evt   [NumPorts] [    8];
  longint unsigned                           bench_tx_evt [NumPorts] [    8];
  longint unsigned                           bench_rx_evt [NumPorts] [    8];
  longint unsigned                           in_retries   [NumPorts];
  longint unsigned                           out_retries  [NumPorts];
  longint unsigned                           flips;
  longint unsigned                           gated_cycles;
  int                                        errors;
  bit                                        trace;

  function new(int unsigned cfg_index, int unsigned router_id, logic [NumPorts-1:0] ports,
               virtual ori_lrr_if lrr_vif);
    this.vif     = lrr_vif;
    this.cfg_idx = cfg_index;
    this.router  = router_id;
    this.port_en = ports;
    this.c       = ori_tb_flit_pkg::tb_cfg(cfg_index);
    this.fwd_pct = 0;
    this.bwd_pct = 0;
    this.pkt_pct = 0;
    this.errors  = 0;
    this.flips   = 0;
    this.trace   = $test$plusargs("trace_inj");
    sb           = new(cfg_index, router_id);
    for (int p = 0; p < NumPorts; p++) begin
      src[p]      = new(c, 1);
      snk[p]      = new((p == int'(ori_pkg::PortLocal)) ? c.ni_depth : c.vc_depth);
      req_kind[p] = -1;
      for (int d = 0; d < int'(c.num_routers); d++) begin
        if (ori_model_dpi_pkg::ori_model_route(int'(cfg_index), int'(router_id), p, d) >= 0) begin
          dsts[p].push_back(d);
        end
      end
    end
    clear();
  endfunction

  function void fail(string msg);
    $error("env cycle %0d: %s", vif.cycle, msg);
    errors++;
  endfunction

  function void clear();
    for (int p = 0; p < NumPorts; p++) begin
      src[p].clear();
      snk[p].clear();
      for (int v = 0; v < NumVc; v++) outq[p][v].delete();
      for (int k = 0; k < 8; k++) begin
        rtr_rx_evt[p][k]   = 0;
        rtr_tx_evt[p][k]   = 0;
        bench_tx_evt[p][k] = 0;
        bench_rx_evt[p][k] = 0;
      end
      in_retries[p]  = 0;
      out_retries[p] = 0;
    end
    sb.clear();
  endfunction

  task reset_dut(int n);
    @(negedge vif.clk_i);
    vif.rst_n = 1'b0;
    drive_idle();
    repeat (n) @(negedge vif.clk_i);
    clear();
    vif.rst_n = 1'b1;
  endtask

  function void drive_idle();
    vif.in_consume    = '0;
    vif.in_nxt_valid  = '0;
    vif.in_nxt_flit   = '0;
    vif.in_ctrl_mask  = '0;
    vif.in_flit_mask  = '0;
    vif.in_bwd_mask   = '0;
    vif.out_leave     = '0;
    vif.out_ctrl_mask = '0;
    vif.out_flit_mask = '0;
    vif.out_bwd_mask  = '0;
  endfunction

  task start();
    vif.rst_n = 1'b0;
    drive_idle();
    fork
      forever begin
        @(negedge vif.clk_i);
        if (vif.rst_n === 1'b1) drive_cycle();
      end
      forever begin
        @(posedge vif.clk_i);
        if (vif.rst_n === 1'b1) sample_cycle();
      end
    join_none
  endtask

  function void request(int unsigned p, int kind, ori_tb_flit_pkg::cw_vec_t mask);
    req_kind[p] = kind;
    req_mask[p] = mask;
  endfunction

  function bit requests_idle();
    for (int p = 0; p < NumPorts; p++) if (req_kind[p] >= 0) return 1'b0;
    return 1'b1;
  endfunction

  function void push_packet(int unsigned p, int unsigned v, int unsigned len);
    ori_tb_flit_pkg::tb_hdr_t h;
    int unsigned              src_id;
    int unsigned              dst;
    if (dsts[p].size() == 0) return;
    dst    = dsts[p][$urandom_range(dsts[p].size()-1)];
    src_id = (p == int'(ori_pkg::PortLocal)) ? router : $urandom_range(c.num_routers - 1);
    for (int unsigned i = 0; i < len; i++) begin
      h = ori_tb_flit_pkg::make_hdr(i == 0, i == len - 1, 1'b0, v, dst, src_id);
      src[p].queue[v].push_back(ori_tb_flit_pkg::make_flit(
                                c, h, {$urandom, $urandom, $urandom, $urandom, $urandom}));
    end
  endfunction

  function logic [31:0] rand_bits(int unsigned width, int unsigned nbits);
    logic [31:0] m;
    m = '0;
    while ($countones(m) < int'(nbits)) m[$urandom_range(width-1)] = 1'b1;
    return m;
  endfunction

  function ori_tb_flit_pkg::flit_vec_t rand_flit_bits(bit hdr);
    ori_tb_flit_pkg::flit_vec_t m;
    int unsigned                w;
    int unsigned                base;
    w    = hdr ? c.hdr_cw_w : c.pl_cw_w;
    base = hdr ? c.pl_cw_w : 0;
    m    = '0;
    while ($countones(m) < 2) m[base+$urandom_range(w-1)] = 1'b1;
    return m;
  endfunction

  // Falling edge: grants, offers, departures and flips of the cycle.
  function void drive_cycle();
    logic         [NumVc-1:0] consume;
    int                       id;
    ori_link_item             it;
    int unsigned              fwd_w;
    int unsigned              bwd_w;
    fwd_w = NumVc + 4 + ori_tb_flit_pkg::secded_r(NumVc + 4);
    bwd_w = NumVc * 3 + 5 + ori_tb_flit_pkg::secded_r(NumVc * 3 + 5);
    drive_idle();
    for (int p = 0; p < NumPorts; p++) begin
      if (!port_en[p]) continue;
      // Traffic into input p
      if (pkt_pct != 0) begin
        for (int v = 0; v < NumVc; v++) begin
          if (src[p].queue[v].size() < 8 && $urandom_range(99) < pkt_pct) begin
            push_packet(p, v, $urandom_range(6, 1));
          end
        end
      end
      src[p].grant(vif.in_avail[p], consume, id);
      vif.in_consume[p] = consume;
      if (id >= 0) begin
        vif.in_nxt_valid[p]                   = '0;
        vif.in_nxt_valid[p][src[p].vc_of(id)] = 1'b1;
        vif.in_nxt_flit[p]                    = src[p].flits[id];
        it                                    = new(src[p].vc_of(id), src[p].flits[id]);
        it.cycle                              = vif.cycle;
        it.port                               = p;
        sb.on_in(p, it);
      end
      // Flips on input link p
      if (req_kind[p] >= 0) begin
        if (req_kind[p] == 3) begin
          vif.in_bwd_mask[p] = 32'(req_mask[p]);
          req_kind[p]        = -1;
          flips++;
        end else if (vif.in_tx_valid[p] != '0 && !vif.in_tx_perf[p].replay) begin
          if (req_kind[p] == 0) vif.in_ctrl_mask[p] = 32'(req_mask[p]);
          else if (req_kind[p] == 1) vif.in_flit_mask[p] = req_mask[p] << c.pl_cw_w;
          else vif.in_flit_mask[p] = ori_tb_flit_pkg::flit_vec_t'(req_mask[p]);
          req_kind[p] = -1;
          flips++;
        end
      end else begin
        if (fwd_pct != 0 && $urandom_range(99) < fwd_pct) begin
          case ($urandom_range(
              2
          ))
            0:       vif.in_ctrl_mask[p] = rand_bits(fwd_w, $urandom_range(3, 1));
            1:       vif.in_flit_mask[p] = rand_flit_bits(1'b1);
            default: vif.in_flit_mask[p] = rand_flit_bits(1'b0);
          endcase
          flips++;
        end
        if (bwd_pct != 0 && $urandom_range(99) < bwd_pct) begin
          vif.in_bwd_mask[p] = rand_bits(bwd_w, $urandom_range(3, 1));
          flips++;
        end
      end
      // Output p: departures and flips
      vif.out_leave[p] = snk[p].leave(vif.cycle);
      if (fwd_pct != 0 && $urandom_range(99) < fwd_pct) begin
        case ($urandom_range(
            2
        ))
          0:       vif.out_ctrl_mask[p] = rand_bits(fwd_w, $urandom_range(3, 1));
          1:       vif.out_flit_mask[p] = rand_flit_bits(1'b1);
          default: vif.out_flit_mask[p] = rand_flit_bits(1'b0);
        endcase
        flips++;
      end
      if (bwd_pct != 0 && $urandom_range(99) < bwd_pct) begin
        vif.out_bwd_mask[p] = rand_bits(bwd_w, $urandom_range(3, 1));
        flips++;
      end
    end
  endfunction

  // Rising edge: what the cycle delivered.
  function void sample_cycle();
    ori_link_item                 it;
    ori_tb_flit_pkg::secded_res_t hr;
    ori_tb_flit_pkg::secded_res_t pr;
    int                           v;
    if (vif.gated === 1'b1) gated_cycles++;
    for (int p = 0; p < NumPorts; p++) begin
      if (!port_en[p]) continue;
      // The flit the router's crossbar hands to the sender of output p
      if (vif.rtr_out_valid[p] != '0) begin
        v = -1;
        for (int u = 0; u < NumVc; u++) if (vif.rtr_out_valid[p][u]) v = u;
        it       = new(v, vif.rtr_out_flit[p] & ori_tb_flit_pkg::flit_mask(c));
        it.cycle = vif.cycle;
        it.port  = p;
        sb.on_out(p, it);
        outq[p][v].push_back(it.flit);
      end
      if (vif.out_acc[p] === 1'b1) begin
        v = -1;
        for (int u = 0; u < NumVc; u++) if (vif.out_valid[p][u]) v = u;
        hr = ori_tb_flit_pkg::flit_hdr_decode(c, vif.out_flit[p]);
        pr = ori_tb_flit_pkg::flit_pl_decode(c, vif.out_flit[p]);
        if (v < 0 || hr.uncorr || pr.uncorr) begin
          fail($sformatf(
               "output %0d: accepted flit with valid %b, uncorrectable %0d %0d",
               p,
               vif.out_valid[p],
               hr.uncorr,
               pr.uncorr
               ));
        end else begin
          if (outq[p][v].size() == 0) begin
            fail($sformatf("output %0d VC %0d: flit accepted that the router never sent", p, v));
          end else begin
            if (ori_tb_flit_pkg::join_flit(c, hr.cw, pr.cw) != outq[p][v][0]) begin
              fail($sformatf(
                   "output %0d VC %0d: accepted %h, the router sent %h next",
                   p,
                   v,
                   ori_tb_flit_pkg::join_flit(
                       c, hr.cw, pr.cw
                   ),
                   outq[p][v][0]
                   ));
            end
            void'(outq[p][v].pop_front());
          end
          snk[p].write(v, vif.cycle);
        end
      end
      if (vif.hdr_err[p].kind != ori_pkg::ErrNone) sb.observe_event(p, 1'b0, vif.hdr_err[p]);
      if (vif.pl_err[p].kind != ori_pkg::ErrNone) sb.observe_event(p, 1'b1, vif.pl_err[p]);
      rtr_rx_evt[p][int'(vif.rtr_rx_evt[p].kind)]++;
      rtr_tx_evt[p][int'(vif.rtr_tx_evt[p].kind)]++;
      bench_tx_evt[p][int'(vif.in_tx_evt[p].kind)]++;
      bench_rx_evt[p][int'(vif.out_rx_evt[p].kind)]++;
      if (vif.in_tx_perf[p].retry) in_retries[p]++;
      if (vif.rtr_tx_perf[p].retry) out_retries[p]++;
    end
  endfunction

  function bit drained();
    for (int p = 0; p < NumPorts; p++) begin
      if (src[p].queued() != 0 || !snk[p].empty()) return 1'b0;
      for (int v = 0; v < NumVc; v++) if (outq[p][v].size() != 0) return 1'b0;
    end
    return sb.pending_flits() == 0 && requests_idle();
  endfunction

  task drain(int timeout, string where);
    int waited;
    pkt_pct = 0;
    fwd_pct = 0;
    bwd_pct = 0;
    waited  = 0;
    while (!drained() && waited < timeout) begin
      @(posedge vif.clk_i);
      waited++;
    end
    repeat (20) @(posedge vif.clk_i);
    if (!drained())
      fail(
          $sformatf(
          "%s: not drained after %0d cycles, %0d flits expected", where, timeout, sb.pending_flits()
          ));
    for (int p = 0; p < NumPorts; p++) begin
      if (!port_en[p]) continue;
      for (int v = 0; v < NumVc; v++) begin
        if (vif.in_credits[p][v] != 8'(c.vc_depth)) begin
          fail($sformatf(
               "%s: input %0d VC %0d: sender credits %0d of %0d (lost credit)",
               where,
               p,
               v,
               vif.in_credits[p][v],
               c.vc_depth
               ));
        end
      end
    end
    sb.check_done(where);
  endtask

endclass
