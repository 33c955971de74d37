// ori_router_vc_buf: flit buffer of one input VC, Depth entries in flops, with empty-buffer
// bypass. Each entry holds the flit and the route computed at arrival from its corrected
// header (one-hot output port and route error), so a buffered head flit needs no route
// computation at the front.
// Front: the oldest entry; when the buffer is empty, the flit on the link for this VC
// (front_valid_o from the raw link valid, front_ok_o only once the link checker accepted it
// with a clean header). The front flit's route is the stored one, or, when bypassing, the one
// computed from the header as received.
// pop_i removes the front flit in the cycle it is asserted (switch grant or discard); a popped
// bypassing flit is never stored. Arriving flits are written at the write pointer whenever
// accepted; the write pointer advances only when the flit stays, so the write enable does not
// wait for allocation. Latency: a stored flit is at the front from the next cycle.
// No handshake: the sender's credit guarantees space; an assertion checks it. stored_o (not
// empty) feeds the router's clock-gate enable.
`include "ori_assert.svh"

module ori_router_vc_buf #(
    parameter int unsigned Depth    = 6,
    parameter int unsigned NumPorts = ori_pkg::NumPorts,
    parameter type         flit_t   = logic
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Arriving flit for this VC
    input  logic                 arr_raw_valid_i,  // link valid bit of this VC, as received
    input  logic                 arr_valid_i,      // accepted by the link checker
    input  logic                 arr_clean_i,      // accepted with a clean header
    input  flit_t                arr_flit_i,       // header corrected or rebuilt
    input  logic  [NumPorts-1:0] arr_port_i,       // route of the corrected header
    input  logic                 arr_rt_err_i,
    input  logic  [NumPorts-1:0] raw_port_i,       // route of the header as received
    input  logic                 raw_rt_err_i,
    // Front of the VC
    output logic                 front_valid_o,    // a flit at the front, maybe not yet checked
    output logic                 front_ok_o,       // the front flit may leave in this cycle
    output flit_t                front_flit_o,
    output logic  [NumPorts-1:0] front_port_o,
    output logic                 front_rt_err_o,
    input  logic                 pop_i,            // the front flit leaves in this cycle
    // Occupancy, for the clock-gate enable (a register decode)
    output logic                 stored_o          // at least one flit is stored
);

  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  `ORI_ASSERT_INIT(DepthInRange, Depth >= 2)

  typedef struct packed {
    flit_t               flit;
    logic [NumPorts-1:0] port;
    logic                rt_err;
  } entry_t;

  entry_t [ Depth-1:0] mem_q;
  logic   [ Depth-1:0] wr_ptr_q;  // one-hot
  logic   [ Depth-1:0] rd_ptr_q;  // one-hot
  logic   [ Depth-1:0] wr_ptr_d;
  logic   [ Depth-1:0] rd_ptr_d;
  logic   [LevelW-1:0] level_q;
  logic   [LevelW-1:0] level_d;
  logic                empty;
  logic                push;
  logic                pop_stored;
  entry_t              arr_entry;
  entry_t              head_entry;

  assign empty     = (level_q == '0);

  // ------------------------------------------------------------------------------------------
  // Storage: written at the write pointer for every accepted flit (a bypassing flit lands in a
  // free entry and is not counted).
  // ------------------------------------------------------------------------------------------
  assign arr_entry = '{flit: arr_flit_i, port: arr_port_i, rt_err: arr_rt_err_i};

  for (genvar e = 0; e < Depth; e++) begin : g_entry
    always_ff @(posedge clk_i) begin : entry_reg
      if (arr_valid_i && wr_ptr_q[e]) begin
        mem_q[e] <= arr_entry;
      end
    end
  end

  ori_onehot_mux #(
      .NumIn (Depth),
      .data_t(entry_t)
  ) u_head_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (rd_ptr_q),
      .data_i(mem_q),
      .data_o(head_entry)
  );

  // ------------------------------------------------------------------------------------------
  // Front: the stored head, or the bypassing flit on the link.
  // ------------------------------------------------------------------------------------------
  assign front_valid_o  = !empty || arr_raw_valid_i;
  assign front_ok_o     = !empty || (arr_valid_i && arr_clean_i);
  assign front_flit_o   = empty ? arr_flit_i : head_entry.flit;
  assign front_port_o   = empty ? raw_port_i : head_entry.port;
  assign front_rt_err_o = empty ? raw_rt_err_i : head_entry.rt_err;
  assign stored_o       = !empty;

  // ------------------------------------------------------------------------------------------
  // Pointers and level
  // ------------------------------------------------------------------------------------------
  assign push           = arr_valid_i && !(empty && pop_i);
  assign pop_stored     = pop_i && !empty;

  always_comb begin : pointer_next
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    if (push) wr_ptr_d = {wr_ptr_q[Depth-2:0], wr_ptr_q[Depth-1]};
    if (pop_stored) rd_ptr_d = {rd_ptr_q[Depth-2:0], rd_ptr_q[Depth-1]};
  end

  always_comb begin : level_next
    level_d = level_q;
    if (push && !pop_stored) begin
      level_d = level_q + 1'b1;
    end else if (pop_stored && !push) begin
      level_d = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_reg
    if (!rst_ni) begin
      wr_ptr_q <= Depth'(1);
      rd_ptr_q <= Depth'(1);
      level_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      level_q  <= level_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(WrPtrOnehot, wr_ptr_q, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(RdPtrOnehot, rd_ptr_q, clk_i, rst_ni)
  `ORI_ASSERT(PtrNonZero, (wr_ptr_q != '0) && (rd_ptr_q != '0), clk_i, rst_ni)
  `ORI_ASSERT(EmptyPtrEqual, empty |-> (wr_ptr_q == rd_ptr_q), clk_i, rst_ni)
  // The sender held a credit, so an arriving flit always finds a free entry.
  `ORI_ASSERT(NoOverflow, arr_valid_i |-> (level_q < FullLevel), clk_i, rst_ni)
  `ORI_ASSERT(LevelInRange, level_q <= FullLevel, clk_i, rst_ni)
  `ORI_ASSERT(PopOnlyOk, pop_i |-> front_ok_o, clk_i, rst_ni)
  `ORI_ASSERT(AcceptOnlyRawValid, arr_valid_i |-> arr_raw_valid_i, clk_i, rst_ni)
  `ORI_ASSERT(StoredIsNotEmpty, stored_o == (level_q != '0), clk_i, rst_ni)

endmodule
