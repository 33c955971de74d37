// ori_ni_eject: ejection side of the NI flit port. The arriving flit is checked as a router
// input checks it (ori_link_rx with CheckDst: header correction, arrival state machine, drain,
// rebuilt poisoned tail, and a head for another node discarded with its packet as a route
// error); the payload of an accepted flit is corrected, or poison is set when it is
// uncorrectable. Accepted flits are written {head, tail, poison, node = src, payload} into a
// per-VC buffer of Cfg.ni_depth entries; ej_valid_o[c] is set while buffer c is not empty.
// With two VCs per class (network document, "ori_ni_flit_port", class merge) a lock and a
// one-bit round-robin pointer per class choose the buffer that serves the class, one whole
// packet at a time; ej_valid_o[c] is then the chosen buffer's not-empty flag.
// Latency: a flit that arrives in cycle t is offered on ej_valid_o in cycle t+1 (the buffer
// has no fall-through). Handshake: ej_valid_o/ej_ready_i per class, a move when both are set.
// Credits: in_bwd_o is a register. One credit per VC is due for each flit the unpacker takes
// and for each flit discarded at arrival; when two fall due in one cycle the second waits in a
// per-VC owed count and is sent in a later cycle, so no credit is lost.
// Events: hdr_err_o (ori_link_rx) and pl_err_o combinational in the arrival cycle.
// Link layer (Cfg.link_retry, link document): ori_link_receiver accepts or rejects each flit
// beside the header check (a rejected flit is neither buffered nor reported here) and returns
// cumulative credits on in_bwd_o; lnk_busy_o is its state that needs the clock, lnk_wake_o its
// compare of the arriving control field with the previous one (NI clock-gate arrival term).
`include "ori_assert.svh"

module ori_ni_eject #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  type           hdr_t      = logic,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    parameter  type           link_bwd_t = logic,
    parameter  type           ni_flit_t  = logic,
    localparam int unsigned   NumClasses = ori_pkg::NumClasses
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Router index of this position (strap)
    input  logic               [ori_pkg::MaxNodeW-1:0] node_i,
    // Ejection to the unpacker, indexed by ori_pkg::msg_class_e
    output logic               [       NumClasses-1:0] ej_valid_o,
    input  logic               [       NumClasses-1:0] ej_ready_i,
    output ni_flit_t           [       NumClasses-1:0] ej_flit_o,        // node = source
    // Link from the router's Local output
    input  link_fwd_t                                  in_fwd_i,
    output link_bwd_t                                  in_bwd_o,
    // Error events
    output ori_pkg::err_evt_t                          hdr_err_o,
    output ori_pkg::err_evt_t                          pl_err_o,
    // Link layer: receiver events, injection on the backward word, activity
    output ori_pkg::link_evt_t                         link_rx_evt_o,
    input  ori_pkg::link_inj_t                         link_inj_i,
    output logic                                       link_inj_fire_o,
    output logic                                       lnk_busy_o,
    output logic                                       lnk_wake_o,       // control word changed
    // Every ejection buffer is empty (idle flag of the flit port)
    output logic                                       bufs_empty_o
);

  localparam int unsigned NumVc = ori_pkg::num_vc(Cfg);
  localparam int unsigned VcW = ori_pkg::vc_id_w(Cfg);
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned DataW = Cfg.flit_data_w;
  localparam int unsigned PlChkW = ori_pkg::pl_chk_w(Cfg);
  localparam int unsigned PlCwW = PlChkW + DataW;
  localparam int unsigned BufDepth = Cfg.ni_depth;
  localparam int unsigned BufLevelW = $clog2(BufDepth + 1);
  localparam int unsigned EvtVcW = $bits(pl_err_o.vc);

  `ORI_ASSERT_INIT(VcPerClassLegal, NumVc == NumClasses * Cfg.vc_per_class)
  `ORI_ASSERT_INIT(VcPerClassMax, Cfg.vc_per_class <= 2)
  `ORI_ASSERT_INIT(NiFlitTypeWidth, $bits(ni_flit_t) == 3 + NodeW + DataW)
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == ori_pkg::link_bwd_w(Cfg))
  `ORI_ASSERT_INIT(EvtSyndFits, PlChkW <= ori_pkg::MaxSyndW)
  `ORI_ASSERT_INIT(EvtVcFits, VcW <= EvtVcW)
  `ORI_ASSERT_INIT(VcFitsFn, NumVc <= ori_pkg::OnehotFnW)

  // ------------------------------------------------------------------------------------------
  // Header check and arrival state machine
  // ------------------------------------------------------------------------------------------
  logic  [NumVc-1:0] acc_valid;
  flit_t             acc_flit;
  logic              acc_clean;
  logic  [NumVc-1:0] disc;
  logic              hdr_bad;
  logic              hdr_poison;
  logic              lnk_acc;

  ori_link_rx #(
      .Cfg       (Cfg),
      .CheckDst  (1'b1),
      .hdr_t     (hdr_t),
      .flit_t    (flit_t),
      .link_fwd_t(link_fwd_t)
  ) u_link_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .node_i      (node_i),
      .in_fwd_i    (in_fwd_i),
      .hdr_bad_o   (hdr_bad),
      .hdr_poison_o(hdr_poison),
      .lnk_acc_i   (lnk_acc),
      .acc_valid_o (acc_valid),
      .acc_flit_o  (acc_flit),
      .acc_clean_o (acc_clean),
      .disc_o      (disc),
      .hdr_err_o   (hdr_err_o)
  );

  // The ejection buffer is written in the arrival cycle whether or not the header needed
  // correction; the clean flag matters only to a router's bypass and allocation.
  logic unused_acc_clean;
  assign unused_acc_clean = acc_clean;

  // ------------------------------------------------------------------------------------------
  // Payload check and correction of the accepted flit
  // ------------------------------------------------------------------------------------------
  hdr_t              acc_hdr;
  logic [ PlCwW-1:0] pl_cw_in;
  logic [ PlCwW-1:0] pl_cw_corr;
  logic [ DataW-1:0] pl_data;
  logic [PlChkW-1:0] pl_syndrome;
  logic              pl_single;
  logic              pl_double;

  assign acc_hdr  = acc_flit.hdr;
  assign pl_cw_in = {acc_flit.pl_chk, acc_flit.payload};

  ori_secded_dec #(
      .DataW(DataW)
  ) u_pl_dec (
      .cw_i      (pl_cw_in),
      .cw_o      (pl_cw_corr),
      .data_o    (pl_data),
      .syndrome_o(pl_syndrome),
      .single_o  (pl_single),
      .double_o  (pl_double)
  );

  // Only the data leaves the flit port; the corrected check bits are not needed.
  logic unused_pl_cw;
  assign unused_pl_cw = ^pl_cw_corr;

  // Header check bits and the vc field stay behind: the buffer index is the VC.
  logic unused_acc_hdr;
  assign unused_acc_hdr = (^acc_flit.hdr_chk) ^ (^acc_hdr.vc);

  ni_flit_t ej_wr_flit;
  logic     acc_any;

  assign acc_any = |acc_valid;

  always_comb begin : ej_flit_build
    ej_wr_flit         = '0;
    ej_wr_flit.head    = acc_hdr.head;
    ej_wr_flit.tail    = acc_hdr.tail;
    ej_wr_flit.poison  = acc_hdr.poison || pl_double;
    ej_wr_flit.node    = acc_hdr.src;
    ej_wr_flit.payload = pl_data;
  end

  // Payload event (ori_pkg::pl_event, shared with the router's payload check): a corrected
  // error is reported; an uncorrectable one only when poison was not already set by an
  // earlier port (a rebuilt tail always carries poison).
  assign pl_err_o = ori_pkg::pl_event(
      acc_any,
      pl_single,
      pl_double,
      acc_hdr.poison,
      ori_pkg::OnehotFnW'(acc_valid),
      ori_pkg::MaxSyndW'(pl_syndrome),
      ori_pkg::MaxNodeW'(acc_hdr.src),
      ori_pkg::MaxNodeW'(acc_hdr.dst)
  );

  // ------------------------------------------------------------------------------------------
  // Per-VC ejection buffers
  // ------------------------------------------------------------------------------------------
  logic     [NumVc-1:0] buf_ready;
  logic     [NumVc-1:0] buf_valid;
  ni_flit_t [NumVc-1:0] buf_flit;
  logic     [NumVc-1:0] pop;
  logic     [NumVc-1:0] buf_rd_ready;

  for (genvar v = 0; v < NumVc; v++) begin : g_buf
    logic [BufLevelW-1:0] buf_level;

    ori_fifo #(
        .Depth (BufDepth),
        .data_t(ni_flit_t)
    ) u_buf (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(acc_valid[v]),
        .wr_ready_o(buf_ready[v]),
        .wr_data_i (ej_wr_flit),
        .rd_valid_o(buf_valid[v]),
        .rd_ready_i(buf_rd_ready[v]),
        .rd_data_o (buf_flit[v]),
        .level_o   (buf_level)
    );

    logic unused_buf_level;
    assign unused_buf_level = ^buf_level;
  end

  if (Cfg.vc_per_class == 1) begin : g_class_direct
    // One buffer per class.
    assign ej_valid_o   = buf_valid;
    assign ej_flit_o    = buf_flit;
    assign pop          = buf_valid & ej_ready_i;
    assign buf_rd_ready = ej_ready_i;
  end else begin : g_class_merge
    // Per class: while locked the locked buffer serves; unlocked, a nonempty buffer, the
    // pointer's when both are (both fronts are heads then). A taken head without tail locks
    // its buffer; a taken tail unlocks and hands the pointer to the other buffer.
    logic [NumClasses-1:0] lock_q;
    logic [NumClasses-1:0] lock_d;
    logic [NumClasses-1:0] lock_sub_q;
    logic [NumClasses-1:0] lock_sub_d;
    logic [NumClasses-1:0] ptr_q;
    logic [NumClasses-1:0] ptr_d;
    logic [NumClasses-1:0] sel_sub;
    logic [NumClasses-1:0] take;

    // Selection from registers only (the unpacker's ready may depend on ej_valid_o).
    always_comb begin : class_select
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (lock_q[c]) begin
          sel_sub[c] = lock_sub_q[c];
        end else if (buf_valid[2*c] && buf_valid[2*c+1]) begin
          sel_sub[c] = ptr_q[c];
        end else begin
          sel_sub[c] = buf_valid[2*c+1];
        end
        ej_valid_o[c] = sel_sub[c] ? buf_valid[2*c+1] : buf_valid[2*c];
        ej_flit_o[c]  = sel_sub[c] ? buf_flit[2*c+1] : buf_flit[2*c];
      end
    end

    always_comb begin : class_take
      lock_d     = lock_q;
      lock_sub_d = lock_sub_q;
      ptr_d      = ptr_q;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        take[c]    = ej_valid_o[c] && ej_ready_i[c];
        pop[2*c]   = take[c] && !sel_sub[c];
        pop[2*c+1] = take[c] && sel_sub[c];
        if (take[c]) begin
          if (ej_flit_o[c].tail) begin
            lock_d[c] = 1'b0;
            ptr_d[c]  = !sel_sub[c];
          end else if (ej_flit_o[c].head) begin
            lock_d[c]     = 1'b1;
            lock_sub_d[c] = sel_sub[c];
          end
        end
      end
    end

    assign buf_rd_ready = pop;

    always_ff @(posedge clk_i or negedge rst_ni) begin : class_merge_reg
      if (!rst_ni) begin
        lock_q     <= '0;
        lock_sub_q <= '0;
        ptr_q      <= '0;
      end else begin
        lock_q     <= lock_d;
        lock_sub_q <= lock_sub_d;
        ptr_q      <= ptr_d;
      end
    end

    // An unlocked class takes only heads; a locked one serves its packet's buffer.
    for (genvar c = 0; c < NumClasses; c++) begin : g_merge_assert
      `ORI_ASSERT(UnlockedTakesHead, (take[c] && !lock_q[c]) |-> ej_flit_o[c].head, clk_i, rst_ni)
      `ORI_ASSERT(LockedTakesBody, (take[c] && lock_q[c]) |-> !ej_flit_o[c].head, clk_i, rst_ni)
    end
  end

  assign bufs_empty_o = (buf_valid == '0);

  // ------------------------------------------------------------------------------------------
  // Credit return register with owed count (ori_credit_return). Credits in flight, buffered
  // flits and owed credits together never exceed the buffer depth, which bounds the count.
  // ------------------------------------------------------------------------------------------
  // With the link layer the receiver counts them into cumulative counts instead.
  if (Cfg.link_retry) begin : g_lnk
    ori_link_receiver #(
        .Cfg       (Cfg),
        .Depth     (BufDepth),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t)
    ) u_link_receiver (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_fwd_i       (in_fwd_i),
        .hdr_bad_i      (hdr_bad),
        .hdr_poison_i   (hdr_poison),
        .acc_o          (lnk_acc),
        .leave_i        (pop),
        .disc_i         (disc),
        .in_bwd_o       (in_bwd_o),
        .link_inj_i     (link_inj_i),
        .link_inj_fire_o(link_inj_fire_o),
        .evt_o          (link_rx_evt_o),
        .busy_o         (lnk_busy_o),
        .wake_o         (lnk_wake_o)
    );
  end else begin : g_no_lnk
    logic [NumVc-1:0] credit;

    ori_credit_return #(
        .NumVc(NumVc),
        .Depth(BufDepth)
    ) u_credit_return (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .leave_i (pop),
        .disc_i  (disc),
        .credit_o(credit)
    );

    always_comb begin : credit_out
      in_bwd_o        = '0;
      in_bwd_o.credit = credit;
    end

    assign lnk_acc         = 1'b1;
    assign lnk_busy_o      = 1'b0;
    assign lnk_wake_o      = 1'b0;
    assign link_rx_evt_o   = '0;
    assign link_inj_fire_o = 1'b0;

    logic unused_lnk;
    assign unused_lnk = hdr_bad ^ hdr_poison ^ (^link_inj_i) ^ (^in_fwd_i.lnk);
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // The sender held a credit, so an accepted flit always finds space.
  `ORI_ASSERT(NoBufOverflow, (acc_valid & ~buf_ready) == '0, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(CreditOnehotIn, acc_valid | disc, clk_i, rst_ni)

endmodule
