// ori_err_log_cnt: the event counters of one error log node (reliability document, "Error log
// node"). Per present log port and kind k one 16-bit counter of err_type_e value k + 1, fed by
// the port's header-side and payload-side events of the cycle (both count, whatever side a
// kind arrives on: one counter may gain 2 in a cycle); per ni_evt_t bit one counter of the
// NI's pulses (present with NiEvtEn).
// Every counter counts all its events of a cycle in that cycle and saturates at 0xFFFF.
// clr_i zeroes every counter; the events of the clear cycle count from zero, so none is lost.
// Counters of absent ports are not built and read zero.
// Counter overflow flag ovf_o (ERR_STATUS counter overflow): set when the node goes from no
// counter at 0xFFFF to some counter at 0xFFFF, so saturation raises it once until the counters
// are cleared (clr_i, which re-arms it); cleared by ovf_clr_i (its write-1-to-clear), a set in
// the clear cycle winning. Clearing the counters leaves the flag.
// Latency: an event in cycle t is in cnt_o from cycle t+1, in ovf_o from cycle t+2. No
// handshake.
`include "ori_assert.svh"

module ori_err_log_cnt #(
    parameter  logic        [ori_rel_pkg::NumLogPorts-1:0] PortEn      = '1,
    parameter  bit                                         NiEvtEn     = 1'b1,
    // NI event counters built (with NiEvtEn); the others read zero
    parameter  logic        [   ori_rel_pkg::NumNiEvt-1:0] NiEvtMask   = '1,
    localparam int unsigned                                NumLogPorts = ori_rel_pkg::NumLogPorts,
    localparam int unsigned                                NumKinds    = ori_rel_pkg::NumCntKinds,
    localparam int unsigned                                NumNiEvt    = ori_rel_pkg::NumNiEvt,
    localparam int unsigned                                CntW        = ori_rel_pkg::CntW
) (
    // Clock and reset
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    // Clear every counter (ERR_CLEAR[1] write); clear the overflow flag (ERR_STATUS[2] W1C)
    input  logic                                                         clr_i,
    input  logic                                                         ovf_clr_i,
    // Registered events of the log ports, and the NI's registered event pulses
    input  ori_pkg::err_type_e [NumLogPorts-1:0]                         hdr_kind_i,
    input  ori_pkg::err_type_e [NumLogPorts-1:0]                         pl_kind_i,
    input  ori_pkg::ni_evt_t                                             ni_evt_i,
    // Counter values
    output logic               [NumLogPorts-1:0][NumKinds-1:0][CntW-1:0] cnt_o,
    output logic               [   NumNiEvt-1:0][    CntW-1:0]           ni_cnt_o,
    output logic                                                         ovf_o
);

  localparam int unsigned IncW = 2;  // at most two events per counter and cycle
  localparam logic [CntW-1:0] CntMax = '1;

  `ORI_ASSERT_INIT(KindsFitType, NumKinds + 1 <= (1 << $bits(ori_pkg::err_type_e)))

  // Saturating add: the 17-bit sum's carry selects the all-ones value.
  function automatic logic [CntW-1:0] sat_add(input logic [CntW-1:0] cnt,
                                              input logic [IncW-1:0] inc);
    logic [CntW:0] sum;
    sum = {1'b0, cnt} + (CntW + 1)'(inc);
    return sum[CntW] ? CntMax : sum[CntW-1:0];
  endfunction

  logic [NumLogPorts-1:0][NumKinds-1:0] port_sat;
  logic [   NumNiEvt-1:0]               ni_sat;

  // ------------------------------------------------------------------------------------------
  // Error counters per log port and kind
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumLogPorts; p++) begin : g_port
    if (PortEn[p]) begin : g_present
      for (genvar k = 0; k < NumKinds; k++) begin : g_kind
        logic [IncW-1:0] inc;
        logic [CntW-1:0] cnt_q;
        logic [CntW-1:0] cnt_d;
        logic            cnt_en;

        always_comb begin : cnt_next
          inc = IncW'(hdr_kind_i[p] == ori_rel_pkg::cnt_kind(k)) +
              IncW'(pl_kind_i[p] == ori_rel_pkg::cnt_kind(k));
          cnt_en = clr_i || (inc != '0);
          cnt_d = clr_i ? CntW'(inc) : sat_add(cnt_q, inc);
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
          if (!rst_ni) begin
            cnt_q <= '0;
          end else if (cnt_en) begin
            cnt_q <= cnt_d;
          end
        end

        assign cnt_o[p][k]    = cnt_q;
        assign port_sat[p][k] = (cnt_q == CntMax);
      end
    end else begin : g_absent
      assign cnt_o[p]    = '0;
      assign port_sat[p] = '0;

      logic unused_kind;
      assign unused_kind = ^{hdr_kind_i[p], pl_kind_i[p]};
    end
  end

  // ------------------------------------------------------------------------------------------
  // NI event counters
  // ------------------------------------------------------------------------------------------
  if (NiEvtEn) begin : g_ni
    logic [NumNiEvt-1:0] ni_evt_bits;
    assign ni_evt_bits = ni_evt_i;

    for (genvar k = 0; k < NumNiEvt; k++) begin : g_evt
      if (NiEvtMask[k]) begin : g_cnt
        logic [CntW-1:0] cnt_q;
        logic [CntW-1:0] cnt_d;
        logic            cnt_en;

        always_comb begin : cnt_next
          cnt_en = clr_i || ni_evt_bits[k];
          cnt_d  = clr_i ? CntW'(ni_evt_bits[k]) : sat_add(cnt_q, IncW'(ni_evt_bits[k]));
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
          if (!rst_ni) begin
            cnt_q <= '0;
          end else if (cnt_en) begin
            cnt_q <= cnt_d;
          end
        end

        assign ni_cnt_o[k] = cnt_q;
        assign ni_sat[k]   = (cnt_q == CntMax);
      end else begin : g_no_cnt
        assign ni_cnt_o[k] = '0;
        assign ni_sat[k]   = 1'b0;

        logic unused_evt;
        assign unused_evt = ni_evt_bits[k];
      end
    end
  end else begin : g_no_ni
    assign ni_cnt_o = '0;
    assign ni_sat   = '0;

    logic unused_ni_evt;
    assign unused_ni_evt = ^ni_evt_i;
  end

  // Counter overflow flag: set when some counter is at 0xFFFF and none was in the cycle
  // before (a registered copy of the OR); a set wins over the clear of the same cycle. The OR
  // of the counters' all-ones compares is the only logic over all counters.
  logic sat_any;
  logic sat_any_q;
  logic ovf_q;
  logic ovf_d;

  assign sat_any = (|port_sat) || (|ni_sat);
  assign ovf_d   = (ovf_q && !ovf_clr_i) || (sat_any && !sat_any_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : ovf_reg
    if (!rst_ni) begin
      sat_any_q <= 1'b0;
      ovf_q     <= 1'b0;
    end else begin
      sat_any_q <= sat_any;
      ovf_q     <= ovf_d;
    end
  end

  assign ovf_o = ovf_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumLogPorts; p++) begin : g_assert
    if (PortEn[p]) begin : g_present_assert
      `ORI_ASSERT_KNOWN(HdrKindKnown, hdr_kind_i[p], clk_i, rst_ni)
      `ORI_ASSERT_KNOWN(PlKindKnown, pl_kind_i[p], clk_i, rst_ni)
    end
  end

endmodule
