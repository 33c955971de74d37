// ori_router_sw_alloc: separable, input-first switch allocator.
// Input stage, per present input port: an ori_rr_arb over its VCs that request (a flit at the
// front, a route and a credit for their output VC); one priority level in this release.
// Output stage, per present output port: an ori_rr_arb over the input ports whose chosen VC
// targets it, with two levels: VCs that already hold their output VC (non-speculative) win
// over head flits whose VC allocation runs in this cycle (speculative).
// A grant is used when the input port won its output port, its flit is confirmed (ok_i: a
// bypassing flit's header was clean) and, if speculative, its VC allocation succeeded in this
// cycle. Only used grants consume a credit, leave the input, release a tail's output VC and
// advance the pointers. A granted but unused output port stays idle for the cycle.
// The credit consumed and the VC a tail releases are those of the chosen VC's output VC (ovc_i;
// with one VC per class the input VC itself).
// Combinational from the requests and the arbiter pointers; in_sel_o (the input-stage choice)
// is earlier than the used grant and loads the stage-1 data register.
`include "ori_assert.svh"

module ori_router_sw_alloc #(
    parameter int unsigned NumPorts = ori_pkg::NumPorts,
    parameter int unsigned NumVc = ori_pkg::NumClasses,
    parameter int unsigned VcPerClass = 1,  // physical VCs per class
    parameter logic [NumPorts-1:0] PortEn = '1  // present ports
) (
    // Clock and reset
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Requests, per input port and VC
    input  logic [NumPorts-1:0][   NumVc-1:0]               req_i,
    input  logic [NumPorts-1:0][   NumVc-1:0]               nonspec_i,  // holds its output VC
    input  logic [NumPorts-1:0][   NumVc-1:0][NumPorts-1:0] port_i,     // one-hot output port
    input  logic [NumPorts-1:0][   NumVc-1:0][   NumVc-1:0] ovc_i,      // one-hot output VC
    input  logic [NumPorts-1:0][   NumVc-1:0]               va_gnt_i,   // VC allocation, now
    input  logic [NumPorts-1:0][   NumVc-1:0]               ok_i,       // the flit is confirmed
    input  logic [NumPorts-1:0][   NumVc-1:0]               tail_i,     // the flit is a tail
    // Grants, per input port and VC
    output logic [NumPorts-1:0][   NumVc-1:0]               in_sel_o,   // input-stage choice
    output logic [NumPorts-1:0][   NumVc-1:0]               gnt_o,      // used grant
    // Grants, per output port
    output logic [NumPorts-1:0][NumPorts-1:0]               out_sel_o,  // [out][in] used grant
    output logic [NumPorts-1:0][   NumVc-1:0]               consume_o,  // [out][vc] credit used
    output logic [NumPorts-1:0][   NumVc-1:0]               release_o   // [out][vc] tail sent
);

  localparam int unsigned InLevels = 1;
  localparam int unsigned InPrioW = $clog2(InLevels + 1);
  localparam int unsigned OutLevels = 2;
  localparam int unsigned OutPrioW = $clog2(OutLevels + 1);
  localparam logic [OutPrioW-1:0] PrioSpec = OutPrioW'(0);
  localparam logic [OutPrioW-1:0] PrioNonspec = OutPrioW'(1);
  localparam int unsigned InIdxW = $clog2(NumVc > 1 ? NumVc : 2);
  localparam int unsigned OutIdxW = $clog2(NumPorts);

  `ORI_ASSERT_INIT(NumPortsInRange, NumPorts >= 2)
  `ORI_ASSERT_INIT(NumVcInRange, NumVc >= 1)

  // Request fields of one input VC, as the input stage passes them to the output stage.
  typedef struct packed {
    logic [NumPorts-1:0] port;
    logic                nonspec;
    logic                va_gnt;
    logic                ok;
  } chosen_t;

  // Input stage results, per input port.
  logic [NumPorts-1:0][   NumVc-1:0] in_gnt;
  logic [NumPorts-1:0]               in_valid;
  logic [NumPorts-1:0][NumPorts-1:0] in_port;  // output port of the chosen VC
  logic [NumPorts-1:0]               in_nonspec;
  logic [NumPorts-1:0]               in_va_gnt;
  logic [NumPorts-1:0]               in_ok;
  logic [NumPorts-1:0][   NumVc-1:0] in_ovc;  // output VC of the chosen VC
  // Output stage results.
  logic [NumPorts-1:0][NumPorts-1:0] out_gnt;  // [out][in]
  logic [NumPorts-1:0][NumPorts-1:0] gnt_by_in;  // [in][out]
  logic [NumPorts-1:0]               won;
  logic [NumPorts-1:0]               used;

  // ------------------------------------------------------------------------------------------
  // Input stage
  // ------------------------------------------------------------------------------------------
  for (genvar i = 0; i < NumPorts; i++) begin : g_in
    if (PortEn[i]) begin : g_present
      logic [ NumVc-1:0][InPrioW-1:0] arb_prio;
      logic [InIdxW-1:0]              unused_gnt_idx;

      assign arb_prio = '0;

      ori_rr_arb #(
          .NumReq   (NumVc),
          .NumLevels(InLevels)
      ) u_arb (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .req_i      (req_i[i]),
          .prio_i     (arb_prio),
          .update_i   (used[i]),
          .gnt_o      (in_gnt[i]),
          .gnt_idx_o  (unused_gnt_idx),
          .gnt_valid_o(in_valid[i])
      );

      // Fields of the chosen VC, one-hot selected by the input-stage grant.
      chosen_t [NumVc-1:0] vc_fields;
      chosen_t             chosen;

      always_comb begin : chosen_fields
        for (int unsigned v = 0; v < NumVc; v++) begin
          vc_fields[v] = '{
              port: port_i[i][v],
              nonspec: nonspec_i[i][v],
              va_gnt: va_gnt_i[i][v],
              ok: ok_i[i][v]
          };
        end
      end

      ori_onehot_mux #(
          .NumIn (NumVc),
          .data_t(chosen_t)
      ) u_chosen_mux (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .sel_i (in_gnt[i]),
          .data_i(vc_fields),
          .data_o(chosen)
      );

      assign in_port[i]    = chosen.port;
      assign in_nonspec[i] = chosen.nonspec;
      assign in_va_gnt[i]  = chosen.va_gnt;
      assign in_ok[i]      = chosen.ok;

      // Output VC of the chosen VC: the input-stage grant itself with one VC per class.
      if (VcPerClass == 1) begin : g_ovc_same
        assign in_ovc[i] = in_gnt[i];

        logic unused_ovc;
        assign unused_ovc = ^ovc_i[i];
      end else begin : g_ovc_sel
        ori_onehot_mux #(
            .NumIn (NumVc),
            .data_t(logic [NumVc-1:0])
        ) u_ovc_mux (
            .clk_i (clk_i),
            .rst_ni(rst_ni),
            .sel_i (in_gnt[i]),
            .data_i(ovc_i[i]),
            .data_o(in_ovc[i])
        );
      end
    end else begin : g_absent
      assign in_gnt[i]     = '0;
      assign in_valid[i]   = 1'b0;
      assign in_port[i]    = '0;
      assign in_nonspec[i] = 1'b0;
      assign in_va_gnt[i]  = 1'b0;
      assign in_ok[i]      = 1'b0;
      assign in_ovc[i]     = '0;

      logic unused_req;
      assign unused_req = ^{req_i[i], nonspec_i[i], port_i[i], ovc_i[i], va_gnt_i[i], ok_i[i],
                            tail_i[i]};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Output stage
  // ------------------------------------------------------------------------------------------
  for (genvar o = 0; o < NumPorts; o++) begin : g_out
    if (PortEn[o]) begin : g_present
      logic [NumPorts-1:0]               arb_req;
      logic [NumPorts-1:0][OutPrioW-1:0] arb_prio;
      logic [ OutIdxW-1:0]               unused_gnt_idx;
      logic                              unused_gnt_valid;

      always_comb begin : request
        for (int unsigned i = 0; i < NumPorts; i++) begin
          arb_req[i]  = in_valid[i] && in_port[i][o];
          arb_prio[i] = in_nonspec[i] ? PrioNonspec : PrioSpec;
        end
      end

      ori_rr_arb #(
          .NumReq   (NumPorts),
          .NumLevels(OutLevels)
      ) u_arb (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .req_i      (arb_req),
          .prio_i     (arb_prio),
          .update_i   (|out_sel_o[o]),
          .gnt_o      (out_gnt[o]),
          .gnt_idx_o  (unused_gnt_idx),
          .gnt_valid_o(unused_gnt_valid)
      );
    end else begin : g_absent
      assign out_gnt[o] = '0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Used grants
  // ------------------------------------------------------------------------------------------
  always_comb begin : grant_use
    for (int unsigned i = 0; i < NumPorts; i++) begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        gnt_by_in[i][o] = out_gnt[o][i];
      end
      won[i]   = |gnt_by_in[i];
      used[i]  = won[i] && in_ok[i] && (in_nonspec[i] || in_va_gnt[i]);
      gnt_o[i] = in_gnt[i] & {NumVc{used[i]}};
    end
  end

  assign in_sel_o = in_gnt;

  always_comb begin : output_grants
    for (int unsigned o = 0; o < NumPorts; o++) begin
      consume_o[o] = '0;
      release_o[o] = '0;
      for (int unsigned i = 0; i < NumPorts; i++) begin
        out_sel_o[o][i] = out_gnt[o][i] && used[i];
        if (out_sel_o[o][i]) begin
          consume_o[o] = consume_o[o] | in_ovc[i];
          if (VcPerClass == 1) begin
            release_o[o] = release_o[o] | (in_gnt[i] & tail_i[i]);
          end else begin
            release_o[o] = release_o[o] | (in_ovc[i] & {NumVc{|(in_gnt[i] & tail_i[i])}});
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert
    `ORI_ASSERT_ONEHOT0(InGntOnehot, in_gnt[p], clk_i, rst_ni)
    `ORI_ASSERT_ONEHOT0(OutGntOnehot, out_gnt[p], clk_i, rst_ni)
    `ORI_ASSERT_ONEHOT0(OutSelOnehot, out_sel_o[p], clk_i, rst_ni)
    `ORI_ASSERT_ONEHOT0(ConsumeOnehot, consume_o[p], clk_i, rst_ni)
    `ORI_ASSERT_ONEHOT0(InPortOnehot, in_port[p], clk_i, rst_ni)
    // An input port wins at most one output port.
    `ORI_ASSERT_ONEHOT0(WonOnce, gnt_by_in[p], clk_i, rst_ni)
    `ORI_ASSERT(GntOnlyReq, (gnt_o[p] & ~req_i[p]) == '0, clk_i, rst_ni)
  end

endmodule
