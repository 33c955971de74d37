// ori_e2e_ovt_mon: counts, at one SI's flit port, the W packets offered on VC1 while the AW of
// their source had not yet been taken from VC2 (a W packet that overtook its AW across the
// VCs). Per source: AW heads taken (VC2 head flits of type AW) against W heads offered.
// Testbench only.
module ori_e2e_ovt_mon #(
    parameter int unsigned NodeW = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // VC2 (requests): a flit taken
    input  logic                    req_valid_i,
    input  logic                    req_ready_i,
    input  logic                    req_head_i,
    input  logic                    req_type_i,   // payload bit 0: 0 AW, 1 AR
    input  logic        [NodeW-1:0] req_node_i,
    // VC1 (write data): a flit offered
    input  logic                    w_valid_i,
    input  logic                    w_ready_i,
    input  logic                    w_head_i,
    input  logic        [NodeW-1:0] w_node_i,
    output int unsigned             overtakes_o
);

  int unsigned aw_taken                                                 [1<<NodeW];
  int unsigned w_seen                                                   [1<<NodeW];
  logic        w_counted;  // the W head now offered was counted already

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken    <= '{default: 0};
      w_seen      <= '{default: 0};
      w_counted   <= 1'b0;
      overtakes_o <= 0;
    end else begin
      if (req_valid_i && req_ready_i && req_head_i && !req_type_i) begin
        aw_taken[req_node_i] <= aw_taken[req_node_i] + 1;
      end
      if (w_valid_i && w_head_i && !w_counted) begin
        w_seen[w_node_i] <= w_seen[w_node_i] + 1;
        if (aw_taken[w_node_i] <= w_seen[w_node_i]) overtakes_o <= overtakes_o + 1;
      end
      w_counted <= w_valid_i && w_head_i && !w_ready_i;
    end
  end

endmodule
