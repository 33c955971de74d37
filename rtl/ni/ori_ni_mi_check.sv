// ori_ni_mi_check: burst legality of one AXI4 address-channel request at the manager interface
// (AXI network interface specification, "Burst legality"). A request is illegal when AxLEN is
// above 15, a WRAP burst is not 2, 4, 8 or 16 beats long or its start address is not aligned
// to the transfer size, AxSIZE is above log2 of the data-bus bytes, an INCR burst crosses a
// 4 KiB boundary, or AxBURST is the reserved encoding. An illegal request is answered locally
// with SLVERR by the caller.
// Combinational, no clock; the caller registers the result with the request.
`include "ori_assert.svh"

module ori_ni_mi_check #(
    parameter  ori_pkg::cfg_t Cfg    = ori_cfg_pkg::EdgeCfg,
    localparam int unsigned   PageW  = 12,                    // byte offset within a 4 KiB page
    localparam int unsigned   LenW   = ori_pkg::AxiLenW,
    localparam int unsigned   SizeW  = ori_pkg::AxiSizeW,
    localparam int unsigned   BurstW = ori_pkg::AxiBurstW
) (
    // Request fields
    input  logic [  LenW-1:0] len_i,
    input  logic [ SizeW-1:0] size_i,
    input  logic [BurstW-1:0] burst_i,
    input  logic [ PageW-1:0] addr_i,    // address bits below the 4 KiB page
    // Result
    output logic              illegal_o
);

  localparam int unsigned StrbW = Cfg.axi_data_w / 8;
  localparam int unsigned MaxSize = $clog2(StrbW);
  localparam int unsigned EndW = PageW + 1;  // page offset plus burst bytes, up to 2 pages
  localparam logic [EndW-1:0] PageBytes = EndW'(1) << PageW;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  // AxLEN of the legal WRAP lengths: 2, 4, 8 and 16 beats.
  localparam logic [LenW-1:0] WrapLen2 = LenW'(1);
  localparam logic [LenW-1:0] WrapLen4 = LenW'(3);
  localparam logic [LenW-1:0] WrapLen8 = LenW'(7);
  localparam logic [LenW-1:0] WrapLen16 = LenW'(15);
  localparam logic [BurstW-1:0] BurstRsvd = BurstW'(3);  // the reserved AxBURST encoding

  `ORI_ASSERT_INIT(DataWidthPow2, (StrbW >= 1) && ((StrbW & (StrbW - 1)) == 0))
  `ORI_ASSERT_INIT(SizeFitsPage, MaxSize + BeatsW <= PageW)

  logic             len_over;
  logic             wrap_len_bad;
  logic             size_over;
  logic             burst_rsvd;
  logic             wrap_unaligned;
  logic             incr_cross;
  logic [PageW-1:0] lane_mask;
  logic [PageW-1:0] addr_aligned;
  logic [ EndW-1:0] burst_bytes;
  logic [ EndW-1:0] burst_end;

  // The 4 KiB check uses the low four length bits only: a longer burst is illegal anyway.
  always_comb begin : burst_span
    lane_mask    = (PageW'(1) << size_i) - PageW'(1);
    burst_bytes  = (EndW'(len_i[BeatsW-1:0]) + EndW'(1)) << size_i;
    addr_aligned = addr_i & ~lane_mask;
    burst_end    = EndW'(addr_aligned) + burst_bytes;
  end

  always_comb begin : legality
    len_over = |len_i[LenW-1:BeatsW];
    wrap_len_bad   = (burst_i == ori_pkg::AxiBurstWrap) &&
        !((len_i == WrapLen2) || (len_i == WrapLen4) || (len_i == WrapLen8) ||
          (len_i == WrapLen16));
    size_over = (size_i > SizeW'(MaxSize));
    burst_rsvd = (burst_i == BurstRsvd);
    wrap_unaligned = (burst_i == ori_pkg::AxiBurstWrap) && ((addr_i & lane_mask) != '0);
    incr_cross = (burst_i == ori_pkg::AxiBurstIncr) && (burst_end > PageBytes);
    illegal_o = len_over || wrap_len_bad || size_over || burst_rsvd || wrap_unaligned || incr_cross;
  end

endmodule
