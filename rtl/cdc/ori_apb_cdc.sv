// ori_apb_cdc: carries one APB4 transfer at a time from the configuration clock (APB4
// subordinate port) to the NoC clock (APB4 manager port toward the register block) and its
// response back, over a four-phase request/acknowledge handshake.
// Configuration side: a transfer seen in its setup phase is captured into registers and req
// rises; pready stays low until ack, synchronized, is seen high. The response, captured from
// the NoC side's registers at that edge, is presented with pready for one cycle; req falls at
// the same edge, and the next transfer is taken only once ack, synchronized, is low again.
// NoC side: req, synchronized, starts a setup phase from a copy of the captured transfer in
// NoC-domain registers, then an access phase until pready; prdata and pslverr are captured,
// ack rises, and ack falls once req, synchronized, is low. A transfer whose req fell before
// its completion (configuration-side reset) is completed on the bus without an ack.
// Only req and ack cross through ori_sync; the transfer and response registers are stable
// for the whole time the other domain samples them.
// Latency with a zero-wait register block, 100 MHz against 500 MHz: a transfer takes 6 to 8
// configuration cycles from its setup phase to its pready cycle, both included.
// Resets: cfg_rst_ni and noc_rst_ni are synchronized resets of their own domains.
`include "ori_assert.svh"

module ori_apb_cdc #(
    parameter  int unsigned AddrW     = 32,
    parameter  int unsigned DataW     = 32,
    parameter  type         apb_req_t = logic,
    parameter  type         apb_rsp_t = logic,
    localparam int unsigned StrbW     = DataW / 8
) (
    // Configuration clock domain: APB4 subordinate port
    input  logic     cfg_clk_i,
    input  logic     cfg_rst_ni,
    input  apb_req_t apb_cfg_req_i,
    output apb_rsp_t apb_cfg_rsp_o,
    // NoC clock domain: APB4 manager port toward the register block
    input  logic     noc_clk_i,
    input  logic     noc_rst_ni,
    output apb_req_t apb_noc_req_o,
    input  apb_rsp_t apb_noc_rsp_i
);

  localparam int unsigned ProtW = 3;
  localparam int unsigned SyncStages = 2;

  `ORI_ASSERT_INIT(DataWidthLegal, (DataW == 8) || (DataW == 16) || (DataW == 32))
  `ORI_ASSERT_INIT(AddrWidthLegal, (AddrW >= 1) && (AddrW <= 32))
  `ORI_ASSERT_INIT(ApbReqTypeWidth, $bits(apb_req_t) == 3 + AddrW + DataW + StrbW + ProtW)
  `ORI_ASSERT_INIT(ApbRspTypeWidth, $bits(apb_rsp_t) == 2 + DataW)

  // Transfer as it crosses to the NoC side
  typedef struct packed {
    logic             pwrite;
    logic [AddrW-1:0] paddr;
    logic [DataW-1:0] pwdata;
    logic [StrbW-1:0] pstrb;
    logic [ProtW-1:0] pprot;
  } xfer_t;

  // Response as it crosses back
  typedef struct packed {
    logic [DataW-1:0] prdata;
    logic             pslverr;
  } result_t;

  typedef enum logic [1:0] {
    CfgIdle    = 2'd0,  // waiting for a transfer, ack low
    CfgReq     = 2'd1,  // req high, waiting for ack
    CfgDone    = 2'd2,  // pready high this cycle, req low
    CfgAckWait = 2'd3   // waiting for ack to fall
  } cfg_state_e;

  typedef enum logic [1:0] {
    NocIdle   = 2'd0,  // waiting for req
    NocSetup  = 2'd1,  // psel high, penable low
    NocAccess = 2'd2,  // psel and penable high until pready
    NocAck    = 2'd3   // ack high, waiting for req to fall
  } noc_state_e;

  // Configuration domain
  xfer_t      xfer_in;
  xfer_t      cfg_xfer_q;
  result_t    cfg_result_q;
  cfg_state_e cfg_state_d;
  cfg_state_e cfg_state_q;
  logic       req_d;
  logic       req_q;
  logic       ack_sync;  // ack, synchronized into the configuration domain
  logic       cfg_capture;
  logic       cfg_complete;
  // NoC domain
  xfer_t      noc_xfer_q;
  result_t    noc_result_q;
  noc_state_e noc_state_d;
  noc_state_e noc_state_q;
  logic       ack_d;
  logic       ack_q;
  logic       req_sync;  // req, synchronized into the NoC domain
  logic       abort_d;
  logic       abort_q;
  logic       noc_start;
  logic       noc_complete;
  // Phases of the two APB4 ports, for the protocol assertions
  logic       cfg_setup;  // setup phase
  logic       cfg_pending;  // transfer open and not completing in this cycle
  logic       cfg_access;  // access phase
  logic       noc_setup;
  logic       noc_pending;
  logic       noc_access;

  // ------------------------------------------------------------------------------------------
  // Configuration domain
  // ------------------------------------------------------------------------------------------
  assign xfer_in = '{
          pwrite: apb_cfg_req_i.pwrite,
          paddr: apb_cfg_req_i.paddr,
          pwdata: apb_cfg_req_i.pwdata,
          pstrb: apb_cfg_req_i.pstrb,
          pprot: apb_cfg_req_i.pprot
      };

  // A transfer is taken in its setup phase (or later, if ack was still high then); the
  // previous handshake must be complete, ack low, so that a late ack is never taken for it.
  assign cfg_capture = (cfg_state_q == CfgIdle) && apb_cfg_req_i.psel && !ack_sync;
  assign cfg_complete = (cfg_state_q == CfgReq) && ack_sync;

  always_comb begin : cfg_state_next
    cfg_state_d = cfg_state_q;
    unique case (cfg_state_q)
      CfgIdle:    if (cfg_capture) cfg_state_d = CfgReq;
      CfgReq:     if (ack_sync) cfg_state_d = CfgDone;
      CfgDone:    cfg_state_d = CfgAckWait;
      CfgAckWait: if (!ack_sync) cfg_state_d = CfgIdle;
      default:    cfg_state_d = CfgIdle;
    endcase
  end

  // req is its own register, not a decode of the state, so that it cannot glitch.
  always_comb begin : req_next
    req_d = (cfg_state_d == CfgReq);
  end

  always_ff @(posedge cfg_clk_i or negedge cfg_rst_ni) begin : cfg_ctrl_reg
    if (!cfg_rst_ni) begin
      cfg_state_q <= CfgIdle;
      req_q       <= 1'b0;
    end else begin
      cfg_state_q <= cfg_state_d;
      req_q       <= req_d;
    end
  end

  // Held while req is high: the NoC side copies it once req has crossed.
  always_ff @(posedge cfg_clk_i) begin : cfg_xfer_reg
    if (cfg_capture) begin
      cfg_xfer_q <= xfer_in;
    end
  end

  // The NoC side holds its response registers while ack is high.
  always_ff @(posedge cfg_clk_i) begin : cfg_result_reg
    if (cfg_complete) begin
      cfg_result_q <= noc_result_q;
    end
  end

  ori_sync #(
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_ack_sync (
      .clk_i (cfg_clk_i),
      .rst_ni(cfg_rst_ni),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  assign apb_cfg_rsp_o = '{
          pready: (cfg_state_q == CfgDone),
          prdata: cfg_result_q.prdata,
          pslverr: (cfg_state_q == CfgDone) && cfg_result_q.pslverr
      };

  // ------------------------------------------------------------------------------------------
  // NoC domain
  // ------------------------------------------------------------------------------------------
  assign noc_start = (noc_state_q == NocIdle) && req_sync;
  assign noc_complete = (noc_state_q == NocAccess) && apb_noc_rsp_i.pready;

  // A req that falls during the transfer (reset of the configuration side) aborts it: the
  // bus transfer still completes, as APB requires, but no ack is given for it.
  always_comb begin : abort_next
    abort_d = 1'b0;
    if ((noc_state_q == NocSetup) || (noc_state_q == NocAccess)) begin
      abort_d = abort_q || !req_sync;
    end
  end

  always_comb begin : noc_state_next
    noc_state_d = noc_state_q;
    unique case (noc_state_q)
      NocIdle:  if (req_sync) noc_state_d = NocSetup;
      NocSetup: noc_state_d = NocAccess;
      NocAccess: begin
        if (apb_noc_rsp_i.pready) begin
          noc_state_d = (req_sync && !abort_q) ? NocAck : NocIdle;
        end
      end
      NocAck:   if (!req_sync) noc_state_d = NocIdle;
      default:  noc_state_d = NocIdle;
    endcase
  end

  // ack is its own register, not a decode of the state, so that it cannot glitch.
  always_comb begin : ack_next
    ack_d = (noc_state_d == NocAck);
  end

  always_ff @(posedge noc_clk_i or negedge noc_rst_ni) begin : noc_ctrl_reg
    if (!noc_rst_ni) begin
      noc_state_q <= NocIdle;
      ack_q       <= 1'b0;
      abort_q     <= 1'b0;
    end else begin
      noc_state_q <= noc_state_d;
      ack_q       <= ack_d;
      abort_q     <= abort_d;
    end
  end

  // Copy of the configuration-side transfer, taken two or more NoC edges after it settled
  // (req's synchronizer), so that the register block's decode starts from NoC-domain flops.
  always_ff @(posedge noc_clk_i) begin : noc_xfer_reg
    if (noc_start) begin
      noc_xfer_q <= cfg_xfer_q;
    end
  end

  always_ff @(posedge noc_clk_i) begin : noc_result_reg
    if (noc_complete) begin
      noc_result_q <= '{prdata: apb_noc_rsp_i.prdata, pslverr: apb_noc_rsp_i.pslverr};
    end
  end

  ori_sync #(
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_req_sync (
      .clk_i (noc_clk_i),
      .rst_ni(noc_rst_ni),
      .d_i   (req_q),
      .q_o   (req_sync)
  );

  assign apb_noc_req_o = '{
          psel: (noc_state_q == NocSetup) || (noc_state_q == NocAccess),
          penable: (noc_state_q == NocAccess),
          pwrite: noc_xfer_q.pwrite,
          paddr: noc_xfer_q.paddr,
          pwdata: noc_xfer_q.pwdata,
          pstrb: noc_xfer_q.pstrb,
          pprot: noc_xfer_q.pprot
      };

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  assign cfg_setup = apb_cfg_req_i.psel && !apb_cfg_req_i.penable;
  assign cfg_access = apb_cfg_req_i.psel && apb_cfg_req_i.penable;
  assign cfg_pending = apb_cfg_req_i.psel && !(apb_cfg_req_i.penable && apb_cfg_rsp_o.pready);
  assign noc_setup = apb_noc_req_o.psel && !apb_noc_req_o.penable;
  assign noc_access = apb_noc_req_o.psel && apb_noc_req_o.penable;
  assign noc_pending = apb_noc_req_o.psel && !(apb_noc_req_o.penable && apb_noc_rsp_i.pready);

  // APB4 manager at the configuration port: setup is followed by access, and the transfer is
  // held stable from its setup phase to its completion.
  `ORI_ASSUME(CfgSetupThenAccess, cfg_setup |=> cfg_access, cfg_clk_i, cfg_rst_ni)
  `ORI_ASSUME(CfgReqStable, cfg_pending |=> apb_cfg_req_i.psel && $stable(xfer_in), cfg_clk_i,
              cfg_rst_ni)
  // pready only in an access phase, for the transfer held at capture.
  `ORI_ASSERT(CfgPreadyInAccess, apb_cfg_rsp_o.pready |-> cfg_access && (xfer_in == cfg_xfer_q),
              cfg_clk_i, cfg_rst_ni)
  // The crossing transfer register is held while req is high.
  `ORI_ASSERT(CfgXferHeldWhileReq, req_q |=> !req_q || $stable(cfg_xfer_q), cfg_clk_i, cfg_rst_ni)
  // Four-phase order: req rises only with ack low; ack rises only with req high.
  `ORI_ASSERT(ReqRisesWithAckLow, $rose(req_q) |-> !$past(ack_sync), cfg_clk_i, cfg_rst_ni)
  `ORI_ASSERT(AckRisesWithReqHigh, $rose(ack_q) |-> $past(req_sync), noc_clk_i, noc_rst_ni)
  // APB4 manager at the NoC port.
  `ORI_ASSERT(NocSetupThenAccess, noc_setup |=> noc_access, noc_clk_i, noc_rst_ni)
  `ORI_ASSERT(NocReqStable, noc_pending |=> apb_noc_req_o.psel && $stable(noc_xfer_q), noc_clk_i,
              noc_rst_ni)
  `ORI_ASSERT_KNOWN(CfgPreadyKnown, apb_cfg_rsp_o.pready, cfg_clk_i, cfg_rst_ni)
  `ORI_ASSERT_KNOWN(NocPselKnown, apb_noc_req_o.psel, noc_clk_i, noc_rst_ni)

endmodule
