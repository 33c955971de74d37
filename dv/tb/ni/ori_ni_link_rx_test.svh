// ori_ni_link_rx_test: the arrival checker ori_link_rx on its own (router document, "Errors";
// network document, the dst check of the ejection port when CheckDst is set). The link agent's
// driver sends random packets on the three VCs with random errors (single- and double-bit
// header and payload flips, VC mismatches, packets without head, poisoned packets, packets for
// another node), without flow control (ori_link_rx has no buffer). Every cycle the scoreboard
// compares the combinational outputs with the reference arrival model (ori_ni_arrival_model):
//   acc_valid_o and disc_o (one-hot0, on the VC of the link's valid), acc_flit_o (corrected
//   header, or the rebuilt poisoned tail re-encoded, payload as received), acc_clean_o for an
//   accepted flit, and hdr_err_o (kind, VC, syndrome, src, dst; none without a flit).
// Reset is asserted under traffic, in the middle of packets and drains.
class ori_ni_link_rx_test;

  localparam int unsigned NumVc = ori_tb_flit_pkg::NumVc;
  localparam int unsigned NoFlowDepth = 1 << 20;  // credits never return: enough for the test

  string                              name;
  virtual ori_ni_tb_if                vif;
  virtual ori_link_if                 lvif;
  ori_tb_flit_pkg::tb_cfg_t           c;
  int unsigned                        node_id;
  bit                                 check_dst;
  ori_link_agent_pkg::ori_link_driver drv;
  ori_ni_arrival_model                model;
  ori_ni_pkt_gen                      gen;
  int unsigned                        errors;
  int unsigned                        cov_evt        [8];
  int unsigned                        cov_acc;
  int unsigned                        cov_disc;
  int unsigned                        cov_rebuilt;
  int unsigned                        cov_from_drain;
  int unsigned                        cov_clean;
  int unsigned                        cov_resets;

  function new(string name, virtual ori_ni_tb_if vif, virtual ori_link_if lvif,
               int unsigned cfg_idx, int unsigned node_id, bit check_dst);
    this.name      = name;
    this.vif       = vif;
    this.lvif      = lvif;
    this.c         = ori_tb_flit_pkg::tb_cfg(cfg_idx);
    this.node_id   = node_id;
    this.check_dst = check_dst;
    drv            = new(lvif, 0, NoFlowDepth);
    model          = new(c, node_id, check_dst);
    gen            = new(c, node_id);
    errors         = 0;
    cov_acc        = 0;
    cov_disc       = 0;
    cov_rebuilt    = 0;
    cov_from_drain = 0;
    cov_clean      = 0;
    cov_resets     = 0;
    for (int unsigned k = 0; k < 8; k++) cov_evt[k] = 0;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $error("%s: cycle %0d: %s", name, vif.cycle, msg);
  endfunction

  protected function void check(int unsigned k);
    logic                       [NumVc-1:0] valid;
    logic                       [NumVc-1:0] want_acc;
    logic                       [NumVc-1:0] want_disc;
    ori_ni_arr_res_t                        r;
    ori_pkg::err_evt_t                      got;
    ori_tb_flit_pkg::flit_vec_t             f;
    int unsigned                            v;
    valid = lvif.valid;
    got   = vif.hdr_err;
    if (valid == '0) begin
      if (vif.acc_valid !== '0 || vif.disc !== '0 || got.kind !== ori_pkg::ErrNone) begin
        fail($sformatf(
             "no flit, but acc_valid_o %b disc_o %b hdr_err_o %s",
             vif.acc_valid,
             vif.disc,
             ori_ni_arrival_model::evt_str(
                 got
             )
             ));
      end
      return;
    end
    v = 0;
    for (int unsigned i = 0; i < NumVc; i++) if (valid[i]) v = i;
    f         = lvif.flit & ori_tb_flit_pkg::flit_mask(c);
    r         = model.arrive(v, f);
    want_acc  = r.acc ? NumVc'(1 << v) : '0;
    want_disc = r.disc ? NumVc'(1 << v) : '0;
    if (vif.acc_valid !== want_acc || vif.disc !== want_disc) begin
      fail($sformatf(
           "VC %0d flit %h: acc_valid_o %b disc_o %b, expected %b %b",
           v,
           f,
           vif.acc_valid,
           vif.disc,
           want_acc,
           want_disc
           ));
    end
    if (r.acc) begin
      if ((vif.acc_flit & ori_tb_flit_pkg::flit_mask(c)) !== r.flit) begin
        fail($sformatf(
             "VC %0d flit %h: acc_flit_o %h, expected %h",
             v,
             f,
             vif.acc_flit & ori_tb_flit_pkg::flit_mask(
                 c
             ),
             r.flit
             ));
      end
      if (vif.acc_clean !== r.clean) begin
        fail($sformatf("VC %0d flit %h: acc_clean_o %b, expected %0d", v, f, vif.acc_clean, r.clean
             ));
      end
    end
    if ((r.evt.kind == ori_pkg::ErrNone) ? (got.kind !== ori_pkg::ErrNone) : (got !== r.evt)) begin
      fail($sformatf(
           "VC %0d flit %h: hdr_err_o %s, expected %s",
           v,
           f,
           ori_ni_arrival_model::evt_str(
               got
           ),
           ori_ni_arrival_model::evt_str(
               r.evt
           )
           ));
    end
    cov_evt[r.evt.kind]++;
    if (r.acc) cov_acc++;
    if (r.disc) cov_disc++;
    if (r.rebuilt) cov_rebuilt++;
    if (r.from_drain) cov_from_drain++;
    if (r.acc && r.clean) cov_clean++;
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni !== 1'b1) begin
        model.reset();
        continue;
      end
      check(vif.cycle);
    end
  endtask

  function void pkt(int unsigned vc, int unsigned len, ori_ni_err_kind_e errs[$] = {},
                    bit poison = 1'b0, bit no_head = 1'b0);
    ori_link_agent_pkg::ori_link_item items[$];
    gen.packet(vc, len, node_id, poison, no_head, errs, items);
    foreach (items[i]) drv.push(items[i]);
  endfunction

  task wait_idle();
    while (!drv.idle()) @(posedge vif.clk_i);
    repeat (2) @(posedge vif.clk_i);
  endtask

  task run();
    ori_link_agent_pkg::ori_link_item items[$];
    ori_pkg::err_type_e               kind;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    vif.rst_ni = 1'b1;
    vif.rst_ni <= #100ps 1'b0;
    fork
      drv.run();
      monitor();
    join_none
    repeat (5) @(posedge vif.clk_i);
    vif.rst_ni <= 1'b1;
    repeat (2) @(posedge vif.clk_i);
    // Directed: each rule of the arrival state machine once, back to back on one VC.
    pkt(0, 3);
    pkt(0, 4, '{ErrKindHdr2});  // ExpectHead, bad header: drain
    pkt(0, 1, '{ErrKindHdr2});  // in Drain
    pkt(0, 2);  // a good head ends the drain
    pkt(0, 5, '{ErrKindNone, ErrKindHdr1, ErrKindHdr2});  // InPacket, bad header: rebuilt
    pkt(0, 3, '{ErrKindNone}, 1'b0, 1'b1);  // Drain, headless packet
    pkt(0, 1);
    pkt(0, 3, '{ErrKindNone}, 1'b0, 1'b1);  // ExpectHead, headless: event
    pkt(0, 2, '{ErrKindVcMis});
    pkt(0, 3, '{ErrKindNone, ErrKindVcMis});
    pkt(0, 2, '{ErrKindWrongDst});
    pkt(0, 1, '{ErrKindWrongDst});
    pkt(0, 2, '{ErrKindPl2, ErrKindPl1}, 1'b1);
    pkt(0, 1);
    wait_idle();
    // Random packets on the three VCs, reset twice in the middle of traffic.
    drv.idle_pct = 30;
    for (int unsigned i = 0; i < 3000; i++) begin
      items.delete();
      gen.random_packet($urandom_range(NumVc - 1), 8, 20, 15, items);
      foreach (items[j]) drv.push(items[j]);
      while (drv.queued() > 30) @(posedge vif.clk_i);
      if (i == 1000 || i == 2000) begin
        @(posedge vif.clk_i);
        vif.rst_ni <= 1'b0;
        repeat (2) @(posedge vif.clk_i);
        vif.rst_ni <= 1'b1;
        cov_resets++;
      end
      if (i == 1500) drv.idle_pct = 0;
    end
    wait_idle();
    $display({"%s: %0d accepted (%0d clean), %0d discarded, %0d rebuilt tails, ",
              "%0d drains ended by a head, %0d resets"}, name, cov_acc, cov_clean, cov_disc,
               cov_rebuilt, cov_from_drain, cov_resets);
    for (int unsigned k = 1; k < 8; k++) begin
      kind = ori_pkg::err_type_e'(k);
      if (cov_evt[k] > 0) $display("%s: %s events: %0d", name, kind.name(), cov_evt[k]);
      if (k <= 6 && cov_evt[k] == 0 && (check_dst || kind != ori_pkg::ErrRoute) &&
          kind != ori_pkg::ErrPlCorr && kind != ori_pkg::ErrPlUncorr) begin
        fail($sformatf("no %s event", kind.name()));
      end
    end
    if (!check_dst && cov_evt[ori_pkg::ErrRoute] != 0) fail("ErrRoute without the dst check");
    if (cov_rebuilt == 0 || cov_from_drain == 0 || cov_resets == 0) fail("a scenario is missing");
    if (drv.errors != 0) fail($sformatf("link driver reported %0d errors", drv.errors));
  endtask

endclass
