// ori_fifo: synchronous FIFO in flops, Depth >= 1 entries of data_t (any depth; pointers wrap
// by comparison with Depth - 1).
// Write side: an entry is written when wr_valid_i and wr_ready_o are high; wr_ready_o is low
// exactly when the FIFO is full. It is a register output: a read in the same cycle does not
// raise it, so a full FIFO takes its next write in the cycle after the read.
// Read side: rd_valid_o is high when the FIFO holds an entry and rd_data_o is the entry at the
// read pointer (a Depth:1 multiplexer behind the storage flops, selected by the read-pointer
// register); the entry leaves when rd_ready_i is high. No fall-through:
// an entry written into an empty FIFO is readable in the next cycle (latency one cycle).
// Write and read in the same cycle are allowed whenever wr_ready_o and rd_valid_o are both
// high. clr_i empties the FIFO at the next edge and drops a write or read of that cycle.
// level_o is the number of entries held. Storage has no reset; pointers and level have.
`include "ori_assert.svh"

module ori_fifo #(
    parameter int unsigned Depth  = 4,
    parameter type         data_t = logic [7:0]
) (
    // Clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clr_i,       // synchronous flush
    // Write side
    input  logic                        wr_valid_i,
    output logic                        wr_ready_o,  // not full
    input  data_t                       wr_data_i,
    // Read side
    output logic                        rd_valid_o,  // not empty
    input  logic                        rd_ready_i,
    output data_t                       rd_data_o,   // entry at the read pointer
    // Status
    output logic  [$clog2(Depth+1)-1:0] level_o
);

  localparam int unsigned PtrW = ori_pkg::clog2_min1(Depth);
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  `ORI_ASSERT_INIT(DepthInRange, Depth >= 1)

  logic               push;
  logic               pop;
  logic  [  PtrW-1:0] wr_ptr_d;
  logic  [  PtrW-1:0] wr_ptr_q;
  logic  [  PtrW-1:0] rd_ptr_d;
  logic  [  PtrW-1:0] rd_ptr_q;
  logic  [LevelW-1:0] level_d;
  logic  [LevelW-1:0] level_q;
  data_t              mem_q    [Depth];

  assign wr_ready_o = (level_q != FullLevel);
  assign rd_valid_o = (level_q != '0);
  assign push       = wr_valid_i && wr_ready_o;
  assign pop        = rd_valid_o && rd_ready_i;

  // ------------------------------------------------------------------------------------------
  // Pointers and level
  // ------------------------------------------------------------------------------------------
  always_comb begin : wr_ptr_next
    wr_ptr_d = wr_ptr_q;
    if (clr_i) begin
      wr_ptr_d = '0;
    end else if (push) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_comb begin : rd_ptr_next
    rd_ptr_d = rd_ptr_q;
    if (clr_i) begin
      rd_ptr_d = '0;
    end else if (pop) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_comb begin : level_next
    level_d = level_q;
    if (clr_i) begin
      level_d = '0;
    end else if (push && !pop) begin
      level_d = level_q + 1'b1;
    end else if (pop && !push) begin
      level_d = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      level_q  <= level_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Storage: written at the write pointer, no reset. An entry is read only after its write.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin : mem_reg
    if (push) begin
      mem_q[wr_ptr_q] <= wr_data_i;
    end
  end

  assign rd_data_o = mem_q[rd_ptr_q];
  assign level_o   = level_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(NoWriteWhenFull, push |-> (level_q < FullLevel), clk_i, rst_ni)
  `ORI_ASSERT(NoReadWhenEmpty, pop |-> (level_q != '0), clk_i, rst_ni)
  // Level range, only where the level width can hold values beyond Depth.
  if (Depth + 1 < (1 << LevelW)) begin : g_level_range_chk
    `ORI_ASSERT(LevelInRange, level_q <= FullLevel, clk_i, rst_ni)
  end
  // Pointer range, only where the pointer width can hold values beyond Depth - 1.
  if (Depth < (1 << PtrW)) begin : g_ptr_range_chk
    `ORI_ASSERT(WrPtrInRange, wr_ptr_q <= LastPtr, clk_i, rst_ni)
    `ORI_ASSERT(RdPtrInRange, rd_ptr_q <= LastPtr, clk_i, rst_ni)
  end
  // Equal pointers mean empty or full; different pointers mean neither.
  `ORI_ASSERT(PtrsMatchLevel,
              (wr_ptr_q == rd_ptr_q) == ((level_q == '0) || (level_q == FullLevel)), clk_i, rst_ni)

endmodule
