// ori_err_log_cap: first-error capture, overflow and timeout flags of one error log node
// (reliability document, "Error log node").
// Capturing events: every registered router or NI flit port event except the corrected kinds
// (ErrHdrCorr, ErrPlCorr), and the NI's discard, poison_rsp, late_drop, timeout, lost_rsp and
// sub_timeout pulses (decerr and proto_err are answers to the manager, not faults). All
// events of a cycle are candidates at once, in the order: per log port p = 0 .. NumPorts (the
// NI flit port) its header-side event, then its payload-side event; last the NI's pulses, one
// candidate (captured as kind 7, port NI, with the capturing ni_evt_t bits).
// With no capture held, the first candidate is captured; every other candidate of that cycle,
// and every candidate while a capture is held, sets overflow. The three clears (write-1-to-
// clear bits of ERR_STATUS) act on their own flag each; the candidates of the clear cycle are
// applied after the clears, so none is lost. The timeout flag is set by an NI timeout or
// sub_timeout pulse.
// Latency: an event in cycle t is in the outputs from cycle t+1. No handshake.
`include "ori_assert.svh"

module ori_err_log_cap #(
    localparam int unsigned NumLogPorts = ori_rel_pkg::NumLogPorts
) (
    // Clock and reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Write-1-to-clear of ERR_STATUS: capture, overflow, timeout flag
    input  logic                                clr_cap_i,
    input  logic                                clr_ovf_i,
    input  logic                                clr_timeout_i,
    // Registered events of the log ports (ErrNone at absent ports), and the NI's pulses
    input  ori_pkg::err_evt_t [NumLogPorts-1:0] hdr_evt_i,
    input  ori_pkg::err_evt_t [NumLogPorts-1:0] pl_evt_i,
    input  ori_pkg::ni_evt_t                    ni_evt_i,
    // Flags and the capture record (cap_o is meaningful while cap_valid_o is set)
    output logic                                cap_valid_o,
    output logic                                overflow_o,
    output logic                                timeout_o,
    output ori_rel_pkg::cap_t                   cap_o
);

  localparam int unsigned NumCand = 2 * NumLogPorts + 1;
  localparam int unsigned CandNi = 2 * NumLogPorts;
  localparam int unsigned OnehotFnW = ori_pkg::OnehotFnW;
  localparam int unsigned KindW = $bits(ori_pkg::err_type_e);
  localparam int unsigned LogPortW = ori_rel_pkg::LogPortW;
  // NI event bits that capture: every one except decerr and proto_err.
  localparam ori_pkg::ni_evt_t NiCapMask = '{
      addr_chk: 1'b1,
      data_chk: 1'b1,
      sub_timeout: 1'b1,
      lost_rsp: 1'b1,
      timeout: 1'b1,
      late_drop: 1'b1,
      proto_err: 1'b0,
      decerr: 1'b0,
      poison_rsp: 1'b1,
      discard: 1'b1
  };

  `ORI_ASSERT_INIT(CandFitFn, NumCand <= OnehotFnW)
  `ORI_ASSERT_INIT(PortFitsField, NumLogPorts <= (1 << LogPortW))
  `ORI_ASSERT_INIT(KindFitsField, KindW == $bits(cap_o.kind))

  function automatic logic captures(input ori_pkg::err_type_e kind);
    return (kind != ori_pkg::ErrNone) && (kind != ori_pkg::ErrHdrCorr) &&
        (kind != ori_pkg::ErrPlCorr);
  endfunction

  function automatic ori_rel_pkg::cap_t evt_record(input ori_pkg::err_evt_t evt,
                                                   input logic [LogPortW-1:0] port);
    ori_rel_pkg::cap_t rec;
    rec          = '0;
    rec.kind     = evt.kind;
    rec.port     = port;
    rec.vc       = evt.vc;
    rec.syndrome = evt.syndrome;
    rec.src      = evt.src;
    rec.dst      = evt.dst;
    return rec;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Candidates of this cycle
  // ------------------------------------------------------------------------------------------
  logic              [NumCand-1:0] cand;
  ori_rel_pkg::cap_t [NumCand-1:0] cand_rec;
  logic              [NumCand-1:0] first;
  logic                            any_cand;
  logic                            many_cand;
  ori_pkg::ni_evt_t                ni_cap_bits;

  assign ni_cap_bits = ni_evt_i & NiCapMask;

  always_comb begin : cand_build
    for (int unsigned p = 0; p < NumLogPorts; p++) begin
      cand[2*p]       = captures(hdr_evt_i[p].kind);
      cand[2*p+1]     = captures(pl_evt_i[p].kind);
      cand_rec[2*p]   = evt_record(hdr_evt_i[p], LogPortW'(p));
      cand_rec[2*p+1] = evt_record(pl_evt_i[p], LogPortW'(p));
    end
    cand[CandNi]          = (ni_cap_bits != '0);
    cand_rec[CandNi]      = '0;
    cand_rec[CandNi].kind = ori_rel_pkg::CapKindNi;
    cand_rec[CandNi].port = LogPortW'(ori_rel_pkg::LogPortNi);
    cand_rec[CandNi].ni   = ni_cap_bits;
  end

  // The lowest candidate alone; any other candidate of the cycle is an overflow.
  assign first     = NumCand'(ori_pkg::lowest_onehot(OnehotFnW'(cand)));
  assign any_cand  = (cand != '0);
  assign many_cand = ((cand & ~first) != '0);

  ori_rel_pkg::cap_t first_rec;

  ori_onehot_mux #(
      .NumIn (NumCand),
      .data_t(ori_rel_pkg::cap_t)
  ) u_first_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (first),
      .data_i(cand_rec),
      .data_o(first_rec)
  );

  // ------------------------------------------------------------------------------------------
  // Flags next state: the clear first, then this cycle's candidates.
  // ------------------------------------------------------------------------------------------
  logic cap_valid_q;
  logic cap_valid_d;
  logic cap_valid_kept;
  logic overflow_q;
  logic overflow_d;
  logic timeout_q;
  logic timeout_d;
  logic cap_load;

  assign cap_valid_kept = cap_valid_q && !clr_cap_i;
  assign cap_load       = any_cand && !cap_valid_kept;

  always_comb begin : cap_valid_next
    cap_valid_d = cap_valid_kept || any_cand;
  end

  always_comb begin : overflow_next
    overflow_d = (overflow_q && !clr_ovf_i) || (cap_valid_kept && any_cand) || many_cand;
  end

  always_comb begin : timeout_next
    timeout_d = (timeout_q && !clr_timeout_i) || ni_evt_i.timeout || ni_evt_i.sub_timeout;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : flag_reg
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
      overflow_q  <= 1'b0;
      timeout_q   <= 1'b0;
    end else begin
      cap_valid_q <= cap_valid_d;
      overflow_q  <= overflow_d;
      timeout_q   <= timeout_d;
    end
  end

  // Capture record: datapath, loaded with the first candidate when no capture is kept; read
  // only while cap_valid_q is set.
  ori_rel_pkg::cap_t cap_q;

  always_ff @(posedge clk_i) begin : cap_reg
    if (cap_load) begin
      cap_q <= first_rec;
    end
  end

  assign cap_valid_o = cap_valid_q;
  assign overflow_o  = overflow_q;
  assign timeout_o   = timeout_q;
  assign cap_o       = cap_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(FirstOnehot, first, clk_i, rst_ni)
  `ORI_ASSERT(FirstWithCand, any_cand == (first != '0), clk_i, rst_ni)
  `ORI_ASSERT(OverflowOnlyByCand, !overflow_q ##1 overflow_q |-> $past(any_cand), clk_i, rst_ni)
  `ORI_ASSERT(CaptureOnlyByCand, !cap_valid_q ##1 cap_valid_q |-> $past(any_cand), clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(NiEvtKnown, ni_evt_i, clk_i, rst_ni)

endmodule
