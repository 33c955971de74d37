// ori_ni_si_req_unpack: request unpacker of the subordinate interface (VC2).
// AW and AR packets both carry req_t, ReqFlits flits (two on the edge fabric, three on the
// hub); the type bit in the first flit tells them apart. Flits before the tail are kept in an
// assembly register; at the tail the request is complete and leaves in the same cycle:
// - AR: to the read tracker (ar_valid_o / ar_ready_i); the tail waits for ar_ready_i.
// - AW: to the pending-write store (aw_valid_o), which always takes it.
// A request with a poisoned flit, or with another flit count than ReqFlits (a truncated
// packet, whose rebuilt tail is poisoned), cannot be trusted: a poisoned AR is dropped, a
// poisoned AW goes to the store as a marker (aw_marker_o: its slot is unknown, it only takes
// its place in its source's order); discard_o pulses for both. The packet type is then the
// received type bit, the only one there is.
// Latency: combinational from the tail flit to ar_valid_o / aw_valid_o. No state but the
// assembly register and its flit count.
`include "ori_assert.svh"

module ori_ni_si_req_unpack #(
    parameter ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter type           ni_flit_t = logic,
    parameter type           req_t     = logic,
    parameter type           src_req_t = logic,
    parameter bit            Axi5      = 1'b0                   // AXI5: AxADDRCHK generated here
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // VC2 ejection
    input  logic     ej_valid_i,
    output logic     ej_ready_o,
    input  ni_flit_t ej_flit_i,
    // Read issue queue
    output logic     ar_valid_o,
    input  logic     ar_ready_i,
    output src_req_t ar_o,
    // Pending-write store (never refuses)
    output logic     aw_valid_o,
    output src_req_t aw_o,
    output logic     aw_marker_o,
    // Event: a poisoned request was dropped or passed as a marker
    output logic     discard_o,
    // A packet is partly received (for idle_o)
    output logic     busy_o
);

  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned ReqW = $bits(req_t);
  localparam int unsigned ReqFlits = (ReqW + FlitW - 1) / FlitW;
  localparam int unsigned AsmW = ReqFlits * FlitW;
  localparam int unsigned IdxW = $clog2(ReqFlits + 1);
  localparam logic [IdxW-1:0] LastIdx = IdxW'(ReqFlits - 1);
  localparam logic [IdxW-1:0] MaxIdx = IdxW'(ReqFlits);

  `ORI_ASSERT_INIT(ReqFlitsInRange, (ReqFlits >= 1) && (ReqFlits <= 8))

  logic [ReqFlits-1:0][FlitW-1:0] asm_d;
  logic [ReqFlits-1:0][FlitW-1:0] asm_q;
  logic [    IdxW-1:0]            idx;  // position of the arriving flit in its packet
  logic [    IdxW-1:0]            idx_d;
  logic [    IdxW-1:0]            idx_q;
  logic                           poison_acc;  // a poisoned flit so far, this one included
  logic                           poison_d;
  logic                           poison_q;
  logic [    AsmW-1:0]            pkt_bits;
  req_t                           pkt;
  logic                           pkt_bad;
  logic                           take;
  logic                           done;

  // ------------------------------------------------------------------------------------------
  // Assembly: slot idx takes the arriving payload; earlier slots come from the register.
  // ------------------------------------------------------------------------------------------
  assign idx        = ej_flit_i.head ? '0 : idx_q;
  assign poison_acc = ej_flit_i.poison || (!ej_flit_i.head && poison_q);

  always_comb begin : pkt_assemble
    for (int unsigned k = 0; k < ReqFlits; k++) begin
      pkt_bits[k*FlitW+:FlitW] = (idx == IdxW'(k)) ? ej_flit_i.payload : asm_q[k];
    end
  end

  assign pkt        = req_t'(pkt_bits[ReqW-1:0]);
  // Short or long packet, or a poisoned flit: the request is not trusted.
  assign pkt_bad    = poison_acc || (idx != LastIdx);

  // ------------------------------------------------------------------------------------------
  // Handshake: only a complete AR waits (for the issue queue).
  // ------------------------------------------------------------------------------------------
  assign done       = ej_valid_i && ej_flit_i.tail;
  assign ej_ready_o = !(ej_flit_i.tail && pkt.is_ar && !pkt_bad) || ar_ready_i;
  assign take       = ej_valid_i && ej_ready_o;

  // AXI5 AxADDRCHK from the request's address as the flit port delivered it (after its SECDED
  // check), carried with the request to the AXI port.
  logic [$bits(ar_o.addrchk)-1:0] addrchk;

  if (Axi5) begin : g_addrchk
    ori_byte_parity_gen #(
        .Width(Cfg.axi_addr_w)
    ) u_addrchk (
        .data_i(pkt.addr),
        .chk_o (addrchk)
    );
  end else begin : g_no_addrchk
    assign addrchk = '0;
  end

  assign ar_valid_o  = done && pkt.is_ar && !pkt_bad;
  assign ar_o        = '{src: ej_flit_i.node, addrchk: addrchk, req: pkt};
  assign aw_valid_o  = done && !pkt.is_ar;
  assign aw_o        = '{src: ej_flit_i.node, addrchk: addrchk, req: pkt};
  assign aw_marker_o = pkt_bad;
  assign discard_o   = done && pkt_bad;

  // ------------------------------------------------------------------------------------------
  // Registers: flit count and poison (control), assembly slots (datapath, enabled)
  // ------------------------------------------------------------------------------------------
  always_comb begin : idx_next
    idx_d    = idx_q;
    poison_d = poison_q;
    if (take && ej_flit_i.tail) begin
      idx_d    = '0;
      poison_d = 1'b0;
    end else if (take) begin
      idx_d    = (idx == MaxIdx) ? MaxIdx : idx + 1'b1;
      poison_d = poison_acc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      idx_q    <= '0;
      poison_q <= 1'b0;
    end else begin
      idx_q    <= idx_d;
      poison_q <= poison_d;
    end
  end

  always_comb begin : asm_next
    asm_d = asm_q;
    for (int unsigned k = 0; k < ReqFlits; k++) begin
      if (idx == IdxW'(k)) asm_d[k] = ej_flit_i.payload;
    end
  end

  // Only flits before the tail are needed later; the slot of a tail is never read again.
  always_ff @(posedge clk_i) begin : asm_reg
    if (take && !ej_flit_i.tail) begin
      asm_q <= asm_d;
    end
  end

  assign busy_o = (idx_q != '0);

  logic unused_pkt_bits;
  assign unused_pkt_bits = ^pkt_bits;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // The flit port delivers packets whole from their head: a non-head flit follows a non-tail.
  `ORI_ASSERT(HeadFirst, (ej_valid_i && !ej_flit_i.head) |-> (idx_q != '0), clk_i, rst_ni)
  `ORI_ASSERT(ArHeldStable, (ar_valid_o && !ar_ready_i) |=> ar_valid_o, clk_i, rst_ni)

endmodule
