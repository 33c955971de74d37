// ori_router_route_tbl: up-down route table of one router and its node register port.
// Storage: table[dst][phase] of ori_pkg::route_entry_t {valid, port} with one even-parity bit
// per entry. After reset every entry is its strap (strap_tbl_i: ori_strap_pkg::router_strap,
// the configuration's default table of this position) with its parity: a written flag per
// entry, reset to zero, picks the strap until the entry's first write, then the entry's flops
// (a reset value from an input would need flops with an asynchronous load). The flag and the
// multiplexer sit on the table side, off the route computation's path from the destination.
// The whole table is an output: each input port's route computation reads its own entries, so
// there is no read port to share.
// Node registers: a one-cycle req on node_req_i is answered by a one-cycle ack in the next
// cycle. RouteTblBase + 4 * (2 * dst + phase): write wdata[3:0] = {valid, port}, parity
// computed and stored, inverted when wdata[RouteTblInjBit] is set; read rdata[3:0] = {valid,
// port}, rdata[4] = stored parity, rdata[5] = parity check failed. Any other address, any
// address on a dimension-order router, or dst beyond the router count: ack with err, no effect.
// A write updates the table at the end of its req cycle: head flits routed from the next cycle
// on see it.
`include "ori_assert.svh"

module ori_router_route_tbl #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    localparam int unsigned   NumRouters = ori_pkg::num_routers(Cfg)
) (
    // Clock and reset
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Route-table reset entries (position straps), indexed [dst][phase]
    input  ori_pkg::route_entry_t [ori_pkg::MaxRouters-1:0][1:0] strap_tbl_i,
    // Node register port (status chain)
    input  ori_pkg::node_req_t                                   node_req_i,
    output ori_pkg::node_rsp_t                                   node_rsp_o,
    // Table contents, indexed [dst][phase]
    output ori_pkg::route_entry_t [         NumRouters-1:0][1:0] tbl_entry_o,
    output logic                  [         NumRouters-1:0][1:0] tbl_par_o
);

  localparam int unsigned NodeAddrW = ori_pkg::NodeAddrW;
  localparam int unsigned NodeDataW = ori_pkg::NodeDataW;
  localparam int unsigned NumPhases = 2;
  localparam int unsigned EntryW = $bits(ori_pkg::route_entry_t);
  localparam int unsigned RegBytes = 4;
  // Bytes of table address space: one register per destination and phase.
  localparam int unsigned TblBytes = RegBytes * NumPhases * NumRouters;
  // Read data fields.
  localparam int unsigned RdParBit = EntryW;
  localparam int unsigned RdParErrBit = EntryW + 1;
  // Offset bits: [1:0] byte in register, [2] phase, [3 +: NodeW] destination.
  localparam int unsigned PhaseBit = 2;
  localparam int unsigned DstLsb = 3;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(RoutersFitStrap, NumRouters <= ori_pkg::MaxRouters)
  `ORI_ASSERT_INIT(TblFitsAddrSpace, 32'(ori_pkg::RouteTblBase) + TblBytes <= (1 << NodeAddrW))
  `ORI_ASSERT_INIT(RdFieldsFit, RdParErrBit < NodeDataW)
  `ORI_ASSERT_INIT(InjBitFree, ori_pkg::RouteTblInjBit >= EntryW)

  ori_pkg::node_rsp_t rsp_d;
  ori_pkg::node_rsp_t rsp_q;

  if (Cfg.routing == ori_pkg::RouteUpdown) begin : g_table
    ori_pkg::route_entry_t [NumRouters-1:0][NumPhases-1:0] tbl_entry;
    logic                  [NumRouters-1:0][NumPhases-1:0] tbl_par;
    logic                  [ NodeAddrW-1:0]                offset;
    logic                                                  hit;
    logic                  [     NodeW-1:0]                acc_dst;
    logic                                                  acc_phase;
    ori_pkg::route_entry_t                                 wr_entry;
    logic                                                  wr_par;
    ori_pkg::route_entry_t                                 rd_entry;
    logic                                                  rd_par;
    logic                  [NumRouters-1:0][NumPhases-1:0] wr_en;

    // Address decode. offset wraps for addresses below the base and then fails the range check.
    assign offset = node_req_i.addr - ori_pkg::RouteTblBase;
    assign hit = (node_req_i.addr >= ori_pkg::RouteTblBase) && (32'(offset) < TblBytes) &&
        (offset[1:0] == 2'b00);
    assign acc_dst = offset[DstLsb+:NodeW];
    assign acc_phase = offset[PhaseBit];

    assign wr_entry = ori_pkg::route_entry_t'(node_req_i.wdata[EntryW-1:0]);
    assign wr_par = (^node_req_i.wdata[EntryW-1:0]) ^ node_req_i.wdata[ori_pkg::RouteTblInjBit];

    always_comb begin : write_enable
      for (int unsigned d = 0; d < NumRouters; d++) begin
        for (int unsigned ph = 0; ph < NumPhases; ph++) begin
          wr_en[d][ph] = node_req_i.req && node_req_i.write && hit &&
              (acc_dst == NodeW'(d)) && (acc_phase == ph[0]);
        end
      end
    end

    // The route table is control state: an entry reads its strap until it is first written.
    // The entry flops are reset to zero; the written flags select them.
    logic                  [NumRouters-1:0][NumPhases-1:0] written_q;
    ori_pkg::route_entry_t [NumRouters-1:0][NumPhases-1:0] stored_q;
    logic                  [NumRouters-1:0][NumPhases-1:0] stored_par_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : table_reg
      if (!rst_ni) begin
        written_q    <= '0;
        stored_q     <= '0;
        stored_par_q <= '0;
      end else begin
        for (int unsigned d = 0; d < NumRouters; d++) begin
          for (int unsigned ph = 0; ph < NumPhases; ph++) begin
            if (wr_en[d][ph]) begin
              written_q[d][ph]    <= 1'b1;
              stored_q[d][ph]     <= wr_entry;
              stored_par_q[d][ph] <= wr_par;
            end
          end
        end
      end
    end

    always_comb begin : table_select
      for (int unsigned d = 0; d < NumRouters; d++) begin
        for (int unsigned ph = 0; ph < NumPhases; ph++) begin
          tbl_entry[d][ph] = written_q[d][ph] ? stored_q[d][ph] : strap_tbl_i[d][ph];
          tbl_par[d][ph]   = written_q[d][ph] ? stored_par_q[d][ph] : ^strap_tbl_i[d][ph];
        end
      end
    end

    // Read: hit guarantees acc_dst < NumRouters.
    assign rd_entry = hit ? tbl_entry[acc_dst][acc_phase] : '0;
    assign rd_par   = hit ? tbl_par[acc_dst][acc_phase] : 1'b0;

    always_comb begin : response
      rsp_d = '0;
      if (node_req_i.req) begin
        rsp_d.ack = 1'b1;
        rsp_d.err = !hit;
        if (hit && !node_req_i.write) begin
          rsp_d.rdata[EntryW-1:0]  = rd_entry;
          rsp_d.rdata[RdParBit]    = rd_par;
          rsp_d.rdata[RdParErrBit] = ^{rd_par, rd_entry};
        end
      end
    end

    assign tbl_entry_o = tbl_entry;

    // Strap entries of destinations beyond the router count are not used.
    if (NumRouters < ori_pkg::MaxRouters) begin : g_unused_strap
      logic unused_strap;
      assign unused_strap = ^strap_tbl_i[ori_pkg::MaxRouters-1:NumRouters];
    end
    assign tbl_par_o = tbl_par;

    // One address decodes to at most one table entry.
    `ORI_ASSERT_ONEHOT0(WrEnOnehot, wr_en, clk_i, rst_ni)

    // Write data bits beyond the entry and the injection bit carry no function.
    logic unused_wdata;
    assign unused_wdata = ^{node_req_i.wdata[NodeDataW-1:ori_pkg::RouteTblInjBit+1],
                            node_req_i.wdata[ori_pkg::RouteTblInjBit-1:EntryW]};
  end else begin : g_no_table
    // Dimension-order router: no node register.
    always_comb begin : response
      rsp_d     = '0;
      rsp_d.ack = node_req_i.req;
      rsp_d.err = node_req_i.req;
    end

    assign tbl_entry_o = '0;
    assign tbl_par_o   = '0;

    logic unused_req;
    assign unused_req = ^{node_req_i.write, node_req_i.addr, node_req_i.wdata, strap_tbl_i};
  end

  // Response register: one-cycle ack in the cycle after req, zero otherwise.
  always_ff @(posedge clk_i or negedge rst_ni) begin : rsp_reg
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign node_rsp_o = rsp_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(AckOneCycleAfterReq, node_req_i.req |=> node_rsp_o.ack, clk_i, rst_ni)
  `ORI_ASSERT(AckOnlyAfterReq, node_rsp_o.ack |-> $past(node_req_i.req), clk_i, rst_ni)

endmodule
