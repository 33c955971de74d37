// ori_ni_mi_rsp_queue: response channel of the manager interface merge: a NumSrc-input
// round-robin arbiter (ori_rr_arb) and the output buffer of Depth entries (ori_ni_mi_rbuf,
// flops or a two-port RAM) toward the AXI port. The caller builds the entry of the granted
// source (wr_data_i, from gnt_idx_o) so that lookups by tag and slot are made once, after the
// grant. With Lock = 1 a source keeps the grant from its first to its end_i entry (an R packet
// run or a local R burst); with Lock = 0 every entry is arbitrated (B).
// Handshakes: valid_i/ready_o per source (ready_o is the grant and the buffer's registered
// not-full flag, so no AXI ready reaches the sources in the same cycle); valid_o/ready_i at
// the output. Latency: an entry pushed in cycle t is offered in cycle t+1 (empty buffer).
`include "ori_assert.svh"

module ori_ni_mi_rsp_queue #(
    parameter  type         data_t = logic,
    parameter  bit          Lock   = 1'b0,
    parameter  int unsigned NumSrc = 2,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned IdxW   = ori_pkg::clog2_min1(NumSrc)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Sources
    input  logic  [NumSrc-1:0] valid_i,
    output logic  [NumSrc-1:0] ready_o,
    input  logic  [NumSrc-1:0] end_i,      // with Lock: this entry ends the source's run
    // Grant and the granted source's entry
    output logic  [  IdxW-1:0] gnt_idx_o,
    output logic               push_o,     // the granted entry enters the queue
    input  data_t              wr_data_i,
    // Output queue
    output logic               valid_o,
    input  logic               ready_i,
    output data_t              data_o,
    // Status
    output logic               empty_o,
    output logic               full_o
);

  localparam int unsigned LevelW = $clog2(Depth + 1);

  logic [NumSrc-1:0] req;
  logic [NumSrc-1:0] gnt;
  logic              gnt_valid;
  logic              q_ready;
  logic [LevelW-1:0] level;

  if (Lock) begin : g_lock
    logic            lock_q;
    logic            lock_d;
    logic [IdxW-1:0] owner_q;
    logic [IdxW-1:0] owner_d;

    always_comb begin : lock_request
      req = valid_i;
      if (lock_q) req = valid_i & (NumSrc'(1) << owner_q);
    end

    always_comb begin : lock_next
      lock_d  = lock_q;
      owner_d = owner_q;
      if (push_o) begin
        lock_d  = !end_i[gnt_idx_o];
        owner_d = gnt_idx_o;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : lock_reg
      if (!rst_ni) begin
        lock_q  <= 1'b0;
        owner_q <= '0;
      end else begin
        lock_q  <= lock_d;
        owner_q <= owner_d;
      end
    end

    `ORI_ASSERT(LockKeepsOwner, (lock_q && push_o) |-> (gnt_idx_o == owner_q), clk_i, rst_ni)
  end else begin : g_no_lock
    assign req = valid_i;

    logic unused_end;
    assign unused_end = ^end_i;
  end

  ori_rr_arb #(
      .NumReq   (NumSrc),
      .NumLevels(1)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .prio_i     ('0),
      .update_i   (push_o),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx_o),
      .gnt_valid_o(gnt_valid)
  );

  assign push_o  = gnt_valid && q_ready;
  assign ready_o = gnt & {NumSrc{q_ready}};

  ori_ni_mi_rbuf #(
      .Depth (Depth),
      .data_t(data_t)
  ) u_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(push_o),
      .wr_ready_o(q_ready),
      .wr_data_i (wr_data_i),
      .rd_valid_o(valid_o),
      .rd_ready_i(ready_i),
      .rd_data_o (data_o),
      .level_o   (level)
  );

  assign empty_o = (level == '0);
  assign full_o  = !q_ready;

  `ORI_ASSERT(OutHeld, (valid_o && !ready_i) |=> (valid_o && $stable(data_o)), clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(GrantOneHot, gnt, clk_i, rst_ni)

endmodule
