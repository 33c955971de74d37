// ori_router_vc_alloc: separable VC allocator. The output VC is fixed by the message class and
// the route: input VC v of every input port asks for the one output VC ovc_i of its class that
// its route gives (with one VC per class, output VC v); the input stage has a single candidate
// and needs no arbiter. Per present output port and VC w an ori_rr_arb over the
// NumPorts * VcPerClass input VCs of w's class (request i * VcPerClass + sub-VC) grants the
// output VC only while it is free.
// A grant is used (it takes the output VC and advances the pointer) when ok_i confirms the
// requesting flit: a flit that bypasses its buffer is confirmed only at the end of the cycle
// by the header check. A used grant holds the output VC until release_i, the switch grant of
// the packet's tail on it; a single-flit packet takes and frees it in the same cycle, so the
// VC stays free. free_o is a register output (the VC is free again the cycle after the tail).
// Latency: gnt_o combinational from req_i, port_i and the busy registers.
`include "ori_assert.svh"

module ori_router_vc_alloc #(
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
    input  logic [NumPorts-1:0][   NumVc-1:0][NumPorts-1:0] port_i,     // one-hot output port
    input  logic [NumPorts-1:0][   NumVc-1:0][   NumVc-1:0] ovc_i,      // one-hot output VC
    input  logic [NumPorts-1:0][   NumVc-1:0]               ok_i,       // the flit is confirmed
    output logic [NumPorts-1:0][   NumVc-1:0]               gnt_o,      // before ok_i
    // Output VC state, per output port and VC
    input  logic [NumPorts-1:0][   NumVc-1:0]               release_i,
    output logic [NumPorts-1:0][   NumVc-1:0]               free_o,
    // Forwarded flits, per output port (assertions only)
    input  logic [NumPorts-1:0][NumPorts-1:0]               fwd_sel_i,  // [out][in] switch grant
    input  logic [NumPorts-1:0][   NumVc-1:0]               fwd_vc_i    // [out][vc]
);

  localparam int unsigned NumLevels = 1;
  localparam int unsigned PrioW = $clog2(NumLevels + 1);
  // Requests per output VC: input port i's sub-VC s of the output VC's class, at i * VcPerClass
  // + s; with one VC per class simply input port i.
  localparam int unsigned NumReq = NumPorts * VcPerClass;
  localparam int unsigned IdxW = $clog2(NumReq);

  `ORI_ASSERT_INIT(NumPortsInRange, NumPorts >= 2)
  `ORI_ASSERT_INIT(NumVcInRange, NumVc >= 1)
  `ORI_ASSERT_INIT(VcPerClassInRange, (VcPerClass >= 1) && (NumVc % VcPerClass == 0))

  logic [NumPorts-1:0][NumVc-1:0]             busy_q;
  logic [NumPorts-1:0][NumVc-1:0]             busy_d;
  logic [NumPorts-1:0][NumVc-1:0][NumReq-1:0] arb_gnt;  // [out][vc][in * VcPerClass + sub]
  logic [NumPorts-1:0][NumVc-1:0]             used;  // [out][vc]

  for (genvar o = 0; o < NumPorts; o++) begin : g_out
    for (genvar v = 0; v < NumVc; v++) begin : g_vc
      // First input VC of output VC v's class.
      localparam int unsigned ClassBase = (v / VcPerClass) * VcPerClass;

      if (PortEn[o]) begin : g_present
        logic [NumReq-1:0]            arb_req;
        logic [NumReq-1:0]            arb_ok;
        logic [NumReq-1:0][PrioW-1:0] arb_prio;
        logic [  IdxW-1:0]            unused_gnt_idx;
        logic                         unused_gnt_valid;

        // With one VC per class, input VC v asks only for output VC v: no output VC term.
        always_comb begin : request
          for (int unsigned i = 0; i < NumPorts; i++) begin
            for (int unsigned s = 0; s < VcPerClass; s++) begin
              arb_req[i*VcPerClass+s] = req_i[i][ClassBase+s] && port_i[i][ClassBase+s][o] &&
                                        ((VcPerClass == 1) || ovc_i[i][ClassBase+s][v]) &&
                                        !busy_q[o][v];
              arb_ok[i*VcPerClass+s] = ok_i[i][ClassBase+s];
            end
          end
        end

        assign arb_prio   = '0;
        assign used[o][v] = |(arb_gnt[o][v] & arb_ok);

        ori_rr_arb #(
            .NumReq   (NumReq),
            .NumLevels(NumLevels)
        ) u_arb (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .req_i      (arb_req),
            .prio_i     (arb_prio),
            .update_i   (used[o][v]),
            .gnt_o      (arb_gnt[o][v]),
            .gnt_idx_o  (unused_gnt_idx),
            .gnt_valid_o(unused_gnt_valid)
        );
      end else begin : g_absent
        assign arb_gnt[o][v] = '0;
        assign used[o][v]    = 1'b0;
      end
    end
  end

  // Per input VC: its single request goes to one output VC of one output port, so at most one
  // arbiter grants it.
  always_comb begin : grant_collect
    for (int unsigned i = 0; i < NumPorts; i++) begin
      for (int unsigned v = 0; v < NumVc; v++) begin
        gnt_o[i][v] = 1'b0;
        for (int unsigned o = 0; o < NumPorts; o++) begin
          for (int unsigned w = 0; w < NumVc; w++) begin
            if ((w / VcPerClass) == (v / VcPerClass)) begin
              gnt_o[i][v] = gnt_o[i][v] | arb_gnt[o][w][i*VcPerClass+(v%VcPerClass)];
            end
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Output VC state. A release and a new grant of the same output VC never fall in one cycle:
  // the grant needs the VC free, the release of a held VC needs it busy; a single-flit
  // packet's release belongs to its own grant.
  // ------------------------------------------------------------------------------------------
  assign busy_d = (busy_q | used) & ~release_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : busy_reg
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  assign free_o = ~busy_q;

  // ------------------------------------------------------------------------------------------
  // Assertions. The holder of each output VC (one-hot over input ports) is tracked for the
  // checks only; synthesis removes it.
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NumPorts-1:0][NumVc-1:0][  NumReq-1:0] holder_q;
  logic [NumPorts-1:0][NumVc-1:0][NumPorts-1:0] holder_port;  // [out][vc][in]
  logic [NumPorts-1:0][NumVc-1:0][NumPorts-1:0] gnt_port;  // [out][vc][in]

  always_comb begin : holder_ports
    for (int unsigned o = 0; o < NumPorts; o++) begin
      for (int unsigned v = 0; v < NumVc; v++) begin
        for (int unsigned i = 0; i < NumPorts; i++) begin
          holder_port[o][v][i] = |holder_q[o][v][i*VcPerClass+:VcPerClass];
          gnt_port[o][v][i]    = |arb_gnt[o][v][i*VcPerClass+:VcPerClass];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : holder_reg
    if (!rst_ni) begin
      holder_q <= '0;
    end else begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        for (int unsigned v = 0; v < NumVc; v++) begin
          if (release_i[o][v]) begin
            holder_q[o][v] <= '0;
          end else if (used[o][v]) begin
            holder_q[o][v] <= arb_gnt[o][v];
          end
        end
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_out_assert
    `ORI_ASSERT_ONEHOT0(FwdSelOnehot, fwd_sel_i[o], clk_i, rst_ni)
    `ORI_ASSERT_ONEHOT0(FwdVcOnehot, fwd_vc_i[o], clk_i, rst_ni)
    for (genvar v = 0; v < NumVc; v++) begin : g_vc_assert
      `ORI_ASSERT_ONEHOT0(GntOnehot, arb_gnt[o][v], clk_i, rst_ni)
      `ORI_ASSERT(GntOnlyFree, (|arb_gnt[o][v]) |-> !busy_q[o][v], clk_i, rst_ni)
      `ORI_ASSERT(ReleaseOnlyHeld, release_i[o][v] |-> (busy_q[o][v] || used[o][v]), clk_i, rst_ni)
      // No flit is forwarded on an output VC that its input VC does not hold (or take now).
      for (genvar i = 0; i < NumPorts; i++) begin : g_in_assert
        `ORI_ASSERT(FwdOnlyHeld,
                    (fwd_sel_i[o][i] && fwd_vc_i[o][v]) |->
                        (holder_port[o][v][i] || (used[o][v] && gnt_port[o][v][i])),
                    clk_i, rst_ni)
      end
    end
  end
  for (genvar i = 0; i < NumPorts; i++) begin : g_in_gnt_assert
    for (genvar v = 0; v < NumVc; v++) begin : g_vc_gnt_assert
      `ORI_ASSERT(GntOnlyReq, gnt_o[i][v] |-> req_i[i][v], clk_i, rst_ni)
    end
  end
`else
  logic unused_fwd;
  assign unused_fwd = ^{fwd_sel_i, fwd_vc_i};
`endif

  // With one VC per class the output VC is the input VC and ovc_i is not read.
  if (VcPerClass == 1) begin : g_unused_ovc
    logic unused_ovc;
    assign unused_ovc = ^ovc_i;
  end

endmodule
