// ori_ni_mi_rbuf: response buffer FIFO of the manager interface, Depth entries of data_t, in an
// ori_tech_ram_2p where its rule puts the array into register-file macros
// (ori_tech_pkg::ram_2p_macro_fits, the same in every build), else in flops (ori_fifo).
// RAM variant: the RAM holds the entries behind a two-entry output queue (ori_fifo). An entry
// written while the RAM holds nothing and no read is in flight goes straight into the output
// queue when it has room (zero-load latency of a two-entry queue); otherwise it is written into
// the RAM and read ahead (synchronous read, one cycle) whenever the output queue will have room
// when the data arrive, so one entry per cycle leaves in steady state.
// Handshakes: wr_valid_i/wr_ready_o (registered not-full flag over all entries),
// rd_valid_o/rd_ready_i (the output queue). Latency: an entry written in cycle t is offered in
// t+1 through the bypass, t+3 through the RAM.
`include "ori_assert.svh"

module ori_ni_mi_rbuf #(
    parameter  int unsigned Depth  = 64,
    parameter  type         data_t = logic             [7:0],
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Write side
    input  logic               wr_valid_i,
    output logic               wr_ready_o,  // not full
    input  data_t              wr_data_i,
    // Read side
    output logic               rd_valid_o,  // not empty
    input  logic               rd_ready_i,
    output data_t              rd_data_o,
    // Status
    output logic  [LevelW-1:0] level_o      // entries held
);

  localparam int unsigned Width = $bits(data_t);
  localparam bit UseRam = ori_tech_pkg::ram_2p_macro_fits(Width, Depth, 1);

  `ORI_ASSERT_INIT(DepthInRange, Depth >= 4)

  logic              wr_go;
  logic              rd_go;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;
  logic              full_q;

  assign wr_go      = wr_valid_i && wr_ready_o;
  assign rd_go      = rd_valid_o && rd_ready_i;
  assign wr_ready_o = !full_q;
  assign level_o    = level_q;

  always_comb begin : level_next
    level_d = level_q;
    if (wr_go && !rd_go) level_d = level_q + LevelW'(1);
    if (!wr_go && rd_go) level_d = level_q - LevelW'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : level_reg
    if (!rst_ni) begin
      level_q <= '0;
      full_q  <= 1'b0;
    end else begin
      level_q <= level_d;
      full_q  <= (level_d == LevelW'(Depth));
    end
  end

  if (UseRam) begin : g_ram
    localparam int unsigned AddrW = $clog2(Depth);
    localparam int unsigned OutDepth = 2;
    localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);

    logic  [ AddrW-1:0] wr_ptr_q;
    logic  [ AddrW-1:0] rd_ptr_q;
    logic  [LevelW-1:0] ram_cnt_q;  // entries in the RAM not yet read
    logic  [LevelW-1:0] ram_cnt_d;
    logic               pend_q;  // a RAM read is in flight, its data arrive this cycle
    logic               ram_wr;
    logic               ram_rd;
    logic               bypass;
    logic               out_wr;
    logic               out_ready;
    data_t              out_wr_data;
    logic  [       1:0] out_level;
    logic  [ Width-1:0] ram_rd_data;
    logic  [       1:0] out_next;  // output-queue level at the next edge

    assign out_next    = out_level + 2'(pend_q || bypass) - 2'(rd_go);
    assign bypass      = wr_go && (ram_cnt_q == '0) && !pend_q && out_ready;
    assign ram_wr      = wr_go && !bypass;
    // Read ahead when the data, arriving next cycle, will find room.
    assign ram_rd      = (ram_cnt_q != '0) && (out_next < 2'(OutDepth));
    assign out_wr      = pend_q || bypass;
    assign out_wr_data = pend_q ? data_t'(ram_rd_data) : wr_data_i;

    always_comb begin : ram_count_next
      ram_cnt_d = ram_cnt_q;
      if (ram_wr && !ram_rd) ram_cnt_d = ram_cnt_q + LevelW'(1);
      if (!ram_wr && ram_rd) ram_cnt_d = ram_cnt_q - LevelW'(1);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : ram_ptr_regs
      if (!rst_ni) begin
        wr_ptr_q  <= '0;
        rd_ptr_q  <= '0;
        ram_cnt_q <= '0;
        pend_q    <= 1'b0;
      end else begin
        if (ram_wr) wr_ptr_q <= (wr_ptr_q == LastAddr) ? '0 : wr_ptr_q + AddrW'(1);
        if (ram_rd) rd_ptr_q <= (rd_ptr_q == LastAddr) ? '0 : rd_ptr_q + AddrW'(1);
        ram_cnt_q <= ram_cnt_d;
        pend_q    <= ram_rd;
      end
    end

    ori_tech_ram_2p #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_wr),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(wr_data_i),
        .rd_en_i  (ram_rd),
        .rd_addr_i(rd_ptr_q),
        .rd_data_o(ram_rd_data)
    );

    ori_fifo #(
        .Depth (OutDepth),
        .data_t(data_t)
    ) u_out (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(out_wr),
        .wr_ready_o(out_ready),
        .wr_data_i (out_wr_data),
        .rd_valid_o(rd_valid_o),
        .rd_ready_i(rd_ready_i),
        .rd_data_o (rd_data_o),
        .level_o   (out_level)
    );

    `ORI_ASSERT(OutWriteWhenReady, out_wr |-> out_ready, clk_i, rst_ni)
    `ORI_ASSERT(RamCountInRange, ram_cnt_q <= LevelW'(Depth), clk_i, rst_ni)
    `ORI_ASSERT(RamReadNotEmpty, ram_rd |-> (ram_cnt_q != '0), clk_i, rst_ni)
  end else begin : g_flops
    logic [LevelW-1:0] fifo_level;
    logic              fifo_ready;

    ori_fifo #(
        .Depth (Depth),
        .data_t(data_t)
    ) u_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(wr_go),
        .wr_ready_o(fifo_ready),
        .wr_data_i (wr_data_i),
        .rd_valid_o(rd_valid_o),
        .rd_ready_i(rd_ready_i),
        .rd_data_o (rd_data_o),
        .level_o   (fifo_level)
    );

    logic unused_fifo;
    assign unused_fifo = (^fifo_level) ^ fifo_ready;
  end

  `ORI_ASSERT(LevelInRange, level_q <= LevelW'(Depth), clk_i, rst_ni)
  `ORI_ASSERT(OutHeld, (rd_valid_o && !rd_ready_i) |=> (rd_valid_o && $stable(rd_data_o)), clk_i,
              rst_ni)

endmodule
