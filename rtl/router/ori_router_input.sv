// ori_router_input: one input port of the router (stage 1, and the payload check of stage 2).
// Arrival: ori_link_rx checks the header and runs the per-VC arrival state machine; accepted
// flits enter their VC buffer (ori_router_vc_buf) with the route of their corrected header, or
// bypass an empty buffer. Route computation runs twice: on the header as received (for a
// bypassing flit, beside the header check) and on the corrected header (stored).
// Departure, per VC: Idle (the front flit is a head: VC and switch requests), Active (output
// port and VC locked: switch requests), Discard (front flits removed up to the tail). A head
// with a route error is removed (ErrRoute), one VC per cycle. Requests of a bypassing flit are
// raised from the raw link valid; the allocators use a grant only with front_ok_o, which
// includes the header check, so a flit whose header was corrected competes from the buffer.
// Stage-1 register: the used switch grant's flit and VC. Stage 2: ori_router_pl_check.
// Credits: one per flit that leaves or is discarded, registered on in_bwd_o (ori_credit_return).
// Header-side events: the link checker's first; a route event waits for a cycle without one.
// Hooks: stall_o (credit stall per output port), busy_o (state that needs the clock), from
// registers and the request terms, for the counter node and the clock gate.
// Output VC (router document, "Torus route computation"): per input VC and output port a
// function of the coordinate straps (ovc_onehot); stage 1 selects its flags with it.
// Link layer (Cfg.link_retry, link document): ori_link_receiver checks the control word,
// sequence and payload beside route computation; its late acceptance gates the arrival state
// machine, hence the buffer write and front_ok; it returns cumulative credits on in_bwd_o.
`include "ori_assert.svh"

module ori_router_input #(
    parameter  ori_pkg::cfg_t                          Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  logic           [ori_pkg::NumPorts-1:0] PortEn     = '1,
    parameter  ori_pkg::port_e                         InPort     = ori_pkg::PortLocal,
    parameter  type                                    hdr_t      = logic,
    parameter  type                                    flit_t     = logic,
    parameter  type                                    link_fwd_t = logic,
    parameter  type                                    link_bwd_t = logic,
    localparam int unsigned                            NumPorts   = ori_pkg::NumPorts,
    localparam int unsigned                            NumVc      = ori_pkg::num_vc(Cfg),
    localparam int unsigned                            NumRouters = ori_pkg::num_routers(Cfg)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Position straps: mesh coordinates of the router, phase label of this port
    input logic [ori_pkg::MaxNodeW-1:0] my_x_i,
    input logic [ori_pkg::MaxNodeW-1:0] my_y_i,
    input ori_pkg::route_phase_e phase_i,
    // Input link
    input link_fwd_t in_fwd_i,
    output link_bwd_t in_bwd_o,
    // Route table contents, indexed [dst][phase]
    input ori_pkg::route_entry_t [NumRouters-1:0][1:0] tbl_entry_i,
    input logic [NumRouters-1:0][1:0] tbl_par_i,
    // Allocation requests, per VC
    output logic [NumVc-1:0] va_req_o,
    output logic [NumVc-1:0] sa_req_o,
    output logic [NumVc-1:0] sa_nonspec_o,
    output logic [NumVc-1:0][NumPorts-1:0] port_o,
    output logic [NumVc-1:0][NumVc-1:0] ovc_o,  // one-hot output VC of port_o
    output logic [NumVc-1:0] front_ok_o,
    output logic [NumVc-1:0] front_tail_o,
    // Output VC state, per output port and VC
    input logic [NumPorts-1:0][NumVc-1:0] credit_avail_i,
    input logic [NumPorts-1:0][NumVc-1:0] vc_free_i,
    // Allocation results, per VC
    input logic [NumVc-1:0] va_gnt_i,
    input logic [NumVc-1:0] sa_sel_i,  // input-stage choice
    input logic [NumVc-1:0] sa_gnt_i,  // used switch grant
    // Checked stage-1 flit, to the crossbar
    output flit_t st2_flit_o,
    // Error events of this port
    output ori_pkg::err_evt_t hdr_err_o,
    output ori_pkg::err_evt_t pl_err_o,
    // Link layer: receiver events, injection on the backward word
    output ori_pkg::link_evt_t link_rx_evt_o,
    input ori_pkg::link_inj_t link_inj_i,
    output logic link_inj_fire_o,
    // Performance and clock gating
    output logic [NumPorts-1:0] stall_o,  // a front flit routed to the port waits for a credit
    output logic busy_o,  // state that needs the clock (buffer, stage 1, VC state, credit, event)
    output logic wake_o  // link layer: the control word on the link changed (clock-gate arrival)
);

  localparam int unsigned Depth = Cfg.vc_depth;
  localparam int unsigned OnehotFnW = ori_pkg::OnehotFnW;
  localparam int unsigned EvtVcW = $bits(hdr_err_o.vc);
  localparam int unsigned MaxNodeW = ori_pkg::MaxNodeW;

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == ori_pkg::link_bwd_w(Cfg))
  `ORI_ASSERT_INIT(EvtVcFits, NumVc <= (1 << EvtVcW))
  `ORI_ASSERT_INIT(VcPerClassLegal, NumVc == ori_pkg::NumClasses * Cfg.vc_per_class)

  // Departure state of one VC.
  typedef enum logic [1:0] {
    DepIdle    = 2'd0,  // the front flit, if any, is a head flit: route and allocate
    DepActive  = 2'd1,  // output port and VC locked by the head; the tail releases them
    DepDiscard = 2'd2   // the head had no route: remove flits up to and including the tail
  } dep_state_e;

  // ------------------------------------------------------------------------------------------
  // Arrival check
  // ------------------------------------------------------------------------------------------
  logic              [NumVc-1:0] acc_valid;
  flit_t                         acc_flit;
  logic                          acc_clean;
  logic              [NumVc-1:0] arr_disc;
  ori_pkg::err_evt_t             arr_evt;
  logic                          arr_hdr_bad;
  logic                          arr_hdr_poison;
  logic                          lnk_acc;

  ori_link_rx #(
      .Cfg       (Cfg),
      .CheckDst  (1'b0),
      .hdr_t     (hdr_t),
      .flit_t    (flit_t),
      .link_fwd_t(link_fwd_t)
  ) u_link_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      // No destination check at a router input: the node index is not read.
      .node_i      ('0),
      .in_fwd_i    (in_fwd_i),
      .hdr_bad_o   (arr_hdr_bad),
      .hdr_poison_o(arr_hdr_poison),
      .lnk_acc_i   (lnk_acc),
      .acc_valid_o (acc_valid),
      .acc_flit_o  (acc_flit),
      .acc_clean_o (acc_clean),
      .disc_o      (arr_disc),
      .hdr_err_o   (arr_evt)
  );

  // ------------------------------------------------------------------------------------------
  // Route computation: on the destination as received (bypass, the short path) and on the
  // corrected one (stored with the flit). They agree whenever the header was clean.
  // ------------------------------------------------------------------------------------------
  logic [NumPorts-1:0] raw_port;
  logic                raw_rt_err;
  logic [NumPorts-1:0] acc_port;
  logic                acc_rt_err;

  ori_router_route #(
      .Cfg   (Cfg),
      .PortEn(PortEn),
      .InPort(InPort)
  ) u_route_raw (
      .my_x_i     (my_x_i),
      .my_y_i     (my_y_i),
      .phase_i    (phase_i),
      .dst_i      (in_fwd_i.flit.hdr.dst),
      .tbl_entry_i(tbl_entry_i),
      .tbl_par_i  (tbl_par_i),
      .port_o     (raw_port),
      .err_o      (raw_rt_err)
  );

  ori_router_route #(
      .Cfg   (Cfg),
      .PortEn(PortEn),
      .InPort(InPort)
  ) u_route_acc (
      .my_x_i     (my_x_i),
      .my_y_i     (my_y_i),
      .phase_i    (phase_i),
      .dst_i      (acc_flit.hdr.dst),
      .tbl_entry_i(tbl_entry_i),
      .tbl_par_i  (tbl_par_i),
      .port_o     (acc_port),
      .err_o      (acc_rt_err)
  );

  // ------------------------------------------------------------------------------------------
  // VC buffers
  // ------------------------------------------------------------------------------------------
  logic  [NumVc-1:0]               front_valid;
  logic  [NumVc-1:0]               front_ok;
  flit_t [NumVc-1:0]               front_flit;
  logic  [NumVc-1:0][NumPorts-1:0] front_port;
  logic  [NumVc-1:0]               front_rt_err;
  logic  [NumVc-1:0]               front_tail;
  logic  [NumVc-1:0]               pop;
  logic  [NumVc-1:0]               stored;

  for (genvar v = 0; v < NumVc; v++) begin : g_vc_buf
    ori_router_vc_buf #(
        .Depth   (Depth),
        .NumPorts(NumPorts),
        .flit_t  (flit_t)
    ) u_vc_buf (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .arr_raw_valid_i(in_fwd_i.valid[v]),
        .arr_valid_i    (acc_valid[v]),
        .arr_clean_i    (acc_clean),
        .arr_flit_i     (acc_flit),
        .arr_port_i     (acc_port),
        .arr_rt_err_i   (acc_rt_err),
        .raw_port_i     (raw_port),
        .raw_rt_err_i   (raw_rt_err),
        .front_valid_o  (front_valid[v]),
        .front_ok_o     (front_ok[v]),
        .front_flit_o   (front_flit[v]),
        .front_port_o   (front_port[v]),
        .front_rt_err_o (front_rt_err[v]),
        .pop_i          (pop[v]),
        .stored_o       (stored[v])
    );

    assign front_tail[v] = front_flit[v].hdr.tail;
  end

  // ------------------------------------------------------------------------------------------
  // Allocation requests
  // ------------------------------------------------------------------------------------------
  dep_state_e [NumVc-1:0]                          dep_state_q;
  dep_state_e [NumVc-1:0]                          dep_state_d;
  logic       [NumVc-1:0][NumPorts-1:0]            lock_port_q;
  logic       [NumVc-1:0][NumPorts-1:0]            lock_port_d;

  // Output VC of input VC v toward output port o, one-hot: the class is kept, the sub-VC is the
  // route's VC step (ori_pkg::out_vc). It depends on the coordinate straps only (the dateline
  // terms), so it is quasi-static and off the path from the link: stage 1 selects a credit or
  // free flag with it as a static multiplexer. With one VC per class it is the constant v.
  logic       [NumVc-1:0][NumPorts-1:0][NumVc-1:0] ovc_onehot;

  always_comb begin : output_vc_table
    ovc_onehot = '0;
    for (int unsigned v = 0; v < NumVc; v++) begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        ovc_onehot[v][o][
            ori_pkg::out_vc(Cfg, 32'(my_x_i), 32'(my_y_i), InPort, v, ori_pkg::port_e'(o))] = 1'b1;
      end
    end
  end

  // Credit and output VC state per output port, for each input VC: the flags of its output VC
  // toward that port (with one VC per class the column v of the [out][vc] arrays).
  logic [NumVc-1:0][NumPorts-1:0] avail_col;
  logic [NumVc-1:0][NumPorts-1:0] free_col;

  always_comb begin : output_state_columns
    for (int unsigned v = 0; v < NumVc; v++) begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        avail_col[v][o] = |(credit_avail_i[o] & ovc_onehot[v][o]);
        free_col[v][o]  = |(vc_free_i[o] & ovc_onehot[v][o]);
      end
    end
  end

  // A head flit asks for a switch only when its output VC is free now (else the VC allocation
  // cannot succeed in this cycle) and has a credit; a locked VC asks when it has a credit.
  always_comb begin : requests
    for (int unsigned v = 0; v < NumVc; v++) begin
      logic idle;
      logic active;
      logic head_ok;
      idle = (dep_state_q[v] == DepIdle);
      active = (dep_state_q[v] == DepActive);
      head_ok = front_valid[v] && idle && !front_rt_err[v];
      va_req_o[v] = head_ok;
      sa_req_o[v]     = (front_valid[v] && active && |(lock_port_q[v] & avail_col[v])) ||
                        (head_ok && |(front_port[v] & avail_col[v] & free_col[v]));
      sa_nonspec_o[v] = active;
      port_o[v] = active ? lock_port_q[v] : front_port[v];
    end
  end

  // Output VC of the requested port. The allocators read it only where the class has more
  // than one VC; with one VC per class it is input VC v whenever port_o[v] is set.
  always_comb begin : output_vc
    for (int unsigned v = 0; v < NumVc; v++) begin
      ovc_o[v] = '0;
      for (int unsigned o = 0; o < NumPorts; o++) begin
        ovc_o[v] = ovc_o[v] | (ovc_onehot[v][o] & {NumVc{port_o[v][o]}});
      end
    end
  end

  assign front_ok_o   = front_ok;
  assign front_tail_o = front_tail;

  // Credit stall per output port (router document, "Performance events"): the request terms
  // above without the credit; a separate AND-OR beside the requests, read only by the
  // counter node's entry register.
  always_comb begin : credit_stall
    stall_o = '0;
    for (int unsigned v = 0; v < NumVc; v++) begin
      logic idle;
      logic active;
      logic head_ok;
      idle    = (dep_state_q[v] == DepIdle);
      active  = (dep_state_q[v] == DepActive);
      head_ok = front_valid[v] && idle && !front_rt_err[v];
      if (front_valid[v] && active) begin
        stall_o = stall_o | (lock_port_q[v] & ~avail_col[v]);
      end
      if (head_ok) begin
        stall_o = stall_o | (front_port[v] & free_col[v] & ~avail_col[v]);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Removal without forwarding: heads with a route error (one VC per cycle, lowest first, and
  // only when its event can be taken) and every flit in Discard.
  // ------------------------------------------------------------------------------------------
  logic [NumVc-1:0] rt_rm_cand;
  logic [NumVc-1:0] rt_rm_sel;
  logic [NumVc-1:0] disc_pop;
  logic             rt_evt_pend;
  logic             arr_evt_present;
  logic             rt_rm_allow;

  assign arr_evt_present = (arr_evt.kind != ori_pkg::ErrNone);
  assign rt_rm_allow     = !rt_evt_pend || !arr_evt_present;

  always_comb begin : removal_cand
    for (int unsigned v = 0; v < NumVc; v++) begin
      rt_rm_cand[v] = (dep_state_q[v] == DepIdle) && front_ok[v] && front_rt_err[v];
      disc_pop[v]   = (dep_state_q[v] == DepDiscard) && front_ok[v];
    end
  end

  assign rt_rm_sel = NumVc'(ori_pkg::lowest_onehot(OnehotFnW'(rt_rm_cand))) & {NumVc{rt_rm_allow}};
  assign pop       = sa_gnt_i | disc_pop | rt_rm_sel;

  // ------------------------------------------------------------------------------------------
  // Departure state
  // ------------------------------------------------------------------------------------------
  always_comb begin : departure_fsm
    for (int unsigned v = 0; v < NumVc; v++) begin
      dep_state_d[v] = dep_state_q[v];
      lock_port_d[v] = lock_port_q[v];
      unique case (dep_state_q[v])
        DepIdle: begin
          if (rt_rm_sel[v]) begin
            dep_state_d[v] = front_tail[v] ? DepIdle : DepDiscard;
          end else if (va_gnt_i[v] && front_ok[v]) begin
            lock_port_d[v] = front_port[v];
            dep_state_d[v] = (sa_gnt_i[v] && front_tail[v]) ? DepIdle : DepActive;
          end
        end
        DepActive: begin
          if (sa_gnt_i[v] && front_tail[v]) dep_state_d[v] = DepIdle;
        end
        DepDiscard: begin
          if (disc_pop[v] && front_tail[v]) dep_state_d[v] = DepIdle;
        end
        default: dep_state_d[v] = DepIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : departure_reg
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NumVc; v++) begin
        dep_state_q[v] <= DepIdle;
      end
      lock_port_q <= '0;
    end else begin
      dep_state_q <= dep_state_d;
      lock_port_q <= lock_port_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Credit return: at most two credits of a VC fall due in a cycle (one from the departure
  // side, one from a discard at arrival); one is sent, the other is owed.
  // ------------------------------------------------------------------------------------------
  // With the link layer, the receiver counts them into cumulative counts instead.
  logic [NumVc-1:0] credit;
  logic             lnk_busy;

  if (Cfg.link_retry) begin : g_lnk
    ori_link_receiver #(
        .Cfg       (Cfg),
        .Depth     (Depth),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t)
    ) u_link_receiver (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_fwd_i       (in_fwd_i),
        .hdr_bad_i      (arr_hdr_bad),
        .hdr_poison_i   (arr_hdr_poison),
        .acc_o          (lnk_acc),
        .leave_i        (pop),
        .disc_i         (arr_disc),
        .in_bwd_o       (in_bwd_o),
        .link_inj_i     (link_inj_i),
        .link_inj_fire_o(link_inj_fire_o),
        .evt_o          (link_rx_evt_o),
        .busy_o         (lnk_busy),
        .wake_o         (wake_o)
    );

    assign credit = '0;
  end else begin : g_no_lnk
    ori_credit_return #(
        .NumVc(NumVc),
        .Depth(Depth)
    ) u_credit_return (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .leave_i (pop),
        .disc_i  (arr_disc),
        .credit_o(credit)
    );

    always_comb begin : credit_out
      in_bwd_o        = '0;
      in_bwd_o.credit = credit;
    end

    assign lnk_acc         = 1'b1;
    assign lnk_busy        = 1'b0;
    assign wake_o          = 1'b0;
    assign link_rx_evt_o   = '0;
    assign link_inj_fire_o = 1'b0;

    logic unused_lnk;
    assign unused_lnk = arr_hdr_bad ^ arr_hdr_poison ^ (^link_inj_i) ^ (^in_fwd_i.lnk);
  end

  // ------------------------------------------------------------------------------------------
  // Header-side events: the link checker's event of this cycle first; a route event is held
  // in rt_evt_q and reported in the first cycle without one. A new route removal waits while
  // a held event cannot be reported, so no event is lost.
  // ------------------------------------------------------------------------------------------
  ori_pkg::err_evt_t rt_evt_d;
  ori_pkg::err_evt_t rt_evt_q;
  ori_pkg::err_evt_t rt_evt_new;

  assign rt_evt_pend = (rt_evt_q.kind != ori_pkg::ErrNone);

  always_comb begin : route_event
    rt_evt_new      = '0;
    rt_evt_new.kind = ori_pkg::ErrRoute;
    for (int unsigned v = 0; v < NumVc; v++) begin
      if (rt_rm_sel[v]) begin
        rt_evt_new.vc  = EvtVcW'(v);
        rt_evt_new.src = MaxNodeW'(front_flit[v].hdr.src);
        rt_evt_new.dst = MaxNodeW'(front_flit[v].hdr.dst);
      end
    end
    if (|rt_rm_sel) begin
      rt_evt_d = rt_evt_new;
    end else if (!arr_evt_present) begin
      rt_evt_d = '0;
    end else begin
      rt_evt_d = rt_evt_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : route_event_reg
    if (!rst_ni) begin
      rt_evt_q <= '0;
    end else begin
      rt_evt_q <= rt_evt_d;
    end
  end

  assign hdr_err_o = arr_evt_present ? arr_evt : rt_evt_q;

  // ------------------------------------------------------------------------------------------
  // Stage-1 register. The data register loads the input-stage choice (ahead of the used
  // grant); valid and VC take the used grant.
  // ------------------------------------------------------------------------------------------
  logic              st1_valid_q;
  logic  [NumVc-1:0] st1_vc_q;
  flit_t             st1_flit_q;
  flit_t             st1_flit_d;

  ori_onehot_mux #(
      .NumIn (NumVc),
      .data_t(flit_t)
  ) u_st1_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (sa_sel_i),
      .data_i(front_flit),
      .data_o(st1_flit_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : st1_ctrl_reg
    if (!rst_ni) begin
      st1_valid_q <= 1'b0;
      st1_vc_q    <= '0;
    end else begin
      st1_valid_q <= |sa_gnt_i;
      st1_vc_q    <= sa_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin : st1_data_reg
    if (|sa_sel_i) begin
      st1_flit_q <= st1_flit_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 2: payload check
  // ------------------------------------------------------------------------------------------
  ori_router_pl_check #(
      .Cfg   (Cfg),
      .hdr_t (hdr_t),
      .flit_t(flit_t)
  ) u_pl_check (
      .valid_i (st1_valid_q),
      .vc_i    (st1_vc_q),
      .flit_i  (st1_flit_q),
      .flit_o  (st2_flit_o),
      .pl_err_o(pl_err_o)
  );

  // ------------------------------------------------------------------------------------------
  // State that needs the clock (router document, "Clock gating"): a stored flit, a valid
  // stage-1 register, a VC out of DepIdle, a credit in the return register (a nonzero owed
  // count always comes with it, since the register sends while anything is owed) or a held
  // route event; with the link layer also the receiver's busy_o (dropping, a credit due, or its
  // wake_o: the arriving control field differs from the previous one). Register decodes apart
  // from that compare, which the router also takes directly as a clock-gate arrival term.
  // ------------------------------------------------------------------------------------------
  logic [NumVc-1:0] vc_busy;

  always_comb begin : busy_collect
    for (int unsigned v = 0; v < NumVc; v++) begin
      vc_busy[v] = stored[v] || (dep_state_q[v] != DepIdle) || credit[v];
    end
  end

  assign busy_o = (|vc_busy) || st1_valid_q || rt_evt_pend || lnk_busy;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(RawRouteOnehot, raw_rt_err || $onehot(raw_port), clk_i, rst_ni)
  `ORI_ASSERT(AccRouteOnehot, acc_rt_err || $onehot(acc_port), clk_i, rst_ni)
  `ORI_ASSERT(RawRouteZeroOnErr, !raw_rt_err || (raw_port == '0), clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(SaSelOnehot, sa_sel_i, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(SaGntOnehot, sa_gnt_i, clk_i, rst_ni)
  `ORI_ASSERT(SaGntIsSel, (sa_gnt_i & ~sa_sel_i) == '0, clk_i, rst_ni)
  `ORI_ASSERT(St1VcWithValid, st1_valid_q == (|st1_vc_q), clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(St1VcOnehot, st1_vc_q, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(RouteRemoveOnehot, rt_rm_sel, clk_i, rst_ni)
  for (genvar v = 0; v < NumVc; v++) begin : g_vc_assert
    `ORI_ASSERT(StateLegal, dep_state_q[v] inside {DepIdle, DepActive, DepDiscard}, clk_i, rst_ni)
    `ORI_ASSERT(SaGntOnlyReq, sa_gnt_i[v] |-> (sa_req_o[v] && front_ok[v]), clk_i, rst_ni)
    `ORI_ASSERT(VaGntOnlyReq, va_gnt_i[v] |-> va_req_o[v], clk_i, rst_ni)
    // A speculative switch grant is used only together with its VC allocation.
    `ORI_ASSERT(SpecGntWithVa, (sa_gnt_i[v] && !sa_nonspec_o[v]) |-> va_gnt_i[v], clk_i, rst_ni)
    `ORI_ASSERT(LockOnehot, (dep_state_q[v] == DepActive) |-> $onehot(lock_port_q[v]), clk_i,
                rst_ni)
    `ORI_ASSERT(PopOnce, $onehot0({sa_gnt_i[v], disc_pop[v], rt_rm_sel[v]}), clk_i, rst_ni)
  end
  // A stalled flit is stored or on the link; a stall is only on ports without a credit.
  `ORI_ASSERT(StallNeedsFlit, (stall_o != '0) |-> ((|stored) || (|in_fwd_i.valid)), clk_i, rst_ni)
  for (genvar o = 0; o < NumPorts; o++) begin : g_stall_assert
    `ORI_ASSERT(StallNoCredit, stall_o[o] |-> !(&credit_avail_i[o]), clk_i, rst_ni)
  end

endmodule
