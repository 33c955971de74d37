// ori_ni_mi_quiesce: quiesce acknowledge and status of the manager interface (AXI network
// interface specification, "Quiesce"). quiesce_ack_o is a register: it rises in the cycle
// after quiesce_req_i is high with the interface idle (nothing outstanding or buffered, no AXI
// valid at the port), stays high while quiesce_req_i stays high, and falls in the cycle after
// quiesce_req_i falls. The MI does not refuse requests: the fence is in the clock crossing.
// Four-phase: the acknowledge rises only with the request high and falls only with it low.
`include "ori_assert.svh"

module ori_ni_mi_quiesce (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Quiesce request (level) and the idle state of the interface
    input  logic              quiesce_req_i,
    input  logic              idle_i,
    // Acknowledge (level) and status for the node registers
    output logic              quiesce_ack_o,
    output ori_pkg::ni_stat_t stat_o
);

  logic ack_q;
  logic ack_d;

  assign ack_d = quiesce_req_i && (ack_q || idle_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : ack_reg
    if (!rst_ni) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= ack_d;
    end
  end

  assign quiesce_ack_o = ack_q;

  always_comb begin : status
    stat_o             = '0;
    stat_o.quiesce_req = quiesce_req_i;
    stat_o.quiesce_ack = ack_q;
    stat_o.fenced      = 1'b0;
    stat_o.fenced_rsp  = 1'b0;
  end

  `ORI_ASSERT(AckRisesWithReq, (!ack_q && ack_d) |-> quiesce_req_i, clk_i, rst_ni)
  `ORI_ASSERT(AckFallsWithoutReq, (ack_q && !ack_d) |-> !quiesce_req_i, clk_i, rst_ni)

endmodule
