// ori_ni_mi_decode: address decoder of the manager interface. 16 regions {base, limit, dest,
// enable} at 4 KiB granularity (base and limit are page numbers), reset to Cfg.addr_map; an
// address whose page addr[AddrW-1:12] lies in [base, limit] of an enabled region maps to its
// dest, and the lowest matching index wins. A legal AXI4 burst never crosses a 4 KiB page, so
// the start address decides for every beat. The lookup is split in two for timing, with a
// register between them in the caller: one compare port, which the caller shares between the
// write and read directions (addr_i to the match vector of the enabled regions holding it),
// and per direction a select port (the stored match vector to hit and dest, a priority select
// and a multiplexer).
// Node registers: region i at 0x000 + 16 * i: +0 base page, +4 limit page (PageW bits, the
// bits above read 0), +8 {enable[31], dest[4:0]}.
// An access answers with ack one cycle after req; an unmapped address, a misaligned address or
// a dest that is not a subordinate interface sets err and a write then changes nothing. The
// driver reprograms regions only while the MI is quiet, so a stored match vector never sees a
// region change. Latency: compare and select ports combinational; node access one cycle.
`include "ori_assert.svh"

module ori_ni_mi_decode #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    localparam int unsigned   NumSelect  = 2,
    localparam int unsigned   NumRegions = ori_pkg::NumAddrRegions,
    localparam int unsigned   AddrW      = Cfg.axi_addr_w,
    localparam int unsigned   PageW      = AddrW - ori_pkg::RegionPageOffW,
    localparam int unsigned   NodeW      = ori_pkg::node_w(Cfg)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Compare port, combinational
    input  logic               [     AddrW-1:0]                 addr_i,
    output logic               [NumRegions-1:0]                 match_o,
    // Select ports, combinational
    input  logic               [ NumSelect-1:0][NumRegions-1:0] match_i,
    output logic               [ NumSelect-1:0]                 hit_o,
    output logic               [ NumSelect-1:0][     NodeW-1:0] dest_o,
    // Node registers
    input  ori_pkg::node_req_t                                  node_req_i,
    output ori_pkg::node_rsp_t                                  node_rsp_o
);

  localparam int unsigned RegionW = $clog2(NumRegions);
  localparam int unsigned MaxNodeW = ori_pkg::MaxNodeW;
  localparam int unsigned DataW = ori_pkg::NodeDataW;
  localparam int unsigned NumRouters = ori_pkg::num_routers(Cfg);
  localparam int unsigned EnableBit = 31;
  // Register word within a region (address bits [3:2]).
  localparam logic [1:0] RegBase = 2'd0;
  localparam logic [1:0] RegLimit = 2'd1;
  localparam logic [1:0] RegCtrl = 2'd2;

  `ORI_ASSERT_INIT(AddrFitsRegister, AddrW <= DataW)
  `ORI_ASSERT_INIT(AddrAbovePage, AddrW > ori_pkg::RegionPageOffW)
  `ORI_ASSERT_INIT(NodeFitsField, NodeW <= MaxNodeW)

  // Destinations a region may name: the routers with a subordinate interface (constant table).
  function automatic logic [ori_pkg::MaxRouters-1:0] si_table();
    logic [ori_pkg::MaxRouters-1:0] table_bits;
    table_bits = '0;
    for (int unsigned r = 0; r < NumRouters; r++) table_bits[r] = ori_pkg::is_si(Cfg.ep[r]);
    return table_bits;
  endfunction

  localparam logic [ori_pkg::MaxRouters-1:0] DestIsSi = si_table();

  for (genvar i = 0; i < NumRegions; i++) begin : g_reset_check
    `ORI_ASSERT_INIT(ResetBaseFits, (Cfg.addr_map[i].base >> PageW) == 0)
    `ORI_ASSERT_INIT(ResetLimitFits, (Cfg.addr_map[i].limit >> PageW) == 0)
    `ORI_ASSERT_INIT(ResetDestIsSi, !Cfg.addr_map[i].enable || DestIsSi[Cfg.addr_map[i].dest])
  end

  logic [NumRegions-1:0][   PageW-1:0] base_q;
  logic [NumRegions-1:0][   PageW-1:0] limit_q;
  logic [NumRegions-1:0][MaxNodeW-1:0] dest_q;
  logic [NumRegions-1:0]               enable_q;

  // ------------------------------------------------------------------------------------------
  // Lookup: per region two PageW-bit comparators on the page number (compare port); the
  // lowest matching index selects the destination (select ports: a prefix-OR priority and a
  // one-hot multiplexer).
  // ------------------------------------------------------------------------------------------
  logic [     PageW-1:0]               page;

  assign page = addr_i[AddrW-1:ori_pkg::RegionPageOffW];

  always_comb begin : region_match
    for (int unsigned i = 0; i < NumRegions; i++) begin
      match_o[i] = enable_q[i] && (page >= base_q[i]) && (page <= limit_q[i]);
    end
  end

  // The byte offset within the page does not take part (a burst stays in its page).
  logic unused_page_off;
  assign unused_page_off = ^addr_i[ori_pkg::RegionPageOffW-1:0];

  for (genvar p = 0; p < NumSelect; p++) begin : g_select
    logic [NumRegions-1:0] first;

    assign first = NumRegions'(ori_pkg::lowest_onehot(ori_pkg::OnehotFnW'(match_i[p])));

    always_comb begin : region_select
      dest_o[p] = '0;
      for (int unsigned i = 0; i < NumRegions; i++) begin
        if (first[i]) dest_o[p] = dest_o[p] | dest_q[i][NodeW-1:0];
      end
      hit_o[p] = |match_i[p];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Node register access
  // ------------------------------------------------------------------------------------------
  logic               acc_mapped;
  logic [RegionW-1:0] acc_region;
  logic [        1:0] acc_reg;
  logic               acc_dest_ok;
  logic               acc_err;
  logic               acc_wr;
  logic [  DataW-1:0] acc_rdata;

  assign acc_region = node_req_i.addr[RegionW+3:4];
  assign acc_reg = node_req_i.addr[3:2];
  assign acc_mapped  = (node_req_i.addr[ori_pkg::NodeAddrW-1:RegionW+4] == '0) &&
      (node_req_i.addr[1:0] == 2'b00) && (acc_reg != 2'd3);
  assign acc_dest_ok = (acc_reg != RegCtrl) || !node_req_i.write ||
      DestIsSi[node_req_i.wdata[MaxNodeW-1:0]];
  assign acc_err = !acc_mapped || !acc_dest_ok;
  assign acc_wr = node_req_i.req && node_req_i.write && !acc_err;

  always_comb begin : read_select
    acc_rdata = '0;
    unique case (acc_reg)
      RegBase:  acc_rdata = DataW'(base_q[acc_region]);
      RegLimit: acc_rdata = DataW'(limit_q[acc_region]);
      RegCtrl: begin
        acc_rdata[EnableBit]    = enable_q[acc_region];
        acc_rdata[MaxNodeW-1:0] = dest_q[acc_region];
      end
      default:  acc_rdata = '0;
    endcase
  end

  // Region registers are reset to the configuration's map: they are the decoder's state.
  always_ff @(posedge clk_i or negedge rst_ni) begin : region_regs
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumRegions; i++) begin
        base_q[i]   <= PageW'(Cfg.addr_map[i].base);
        limit_q[i]  <= PageW'(Cfg.addr_map[i].limit);
        dest_q[i]   <= Cfg.addr_map[i].dest;
        enable_q[i] <= Cfg.addr_map[i].enable;
      end
    end else if (acc_wr) begin
      unique case (acc_reg)
        RegBase:  base_q[acc_region] <= node_req_i.wdata[PageW-1:0];
        RegLimit: limit_q[acc_region] <= node_req_i.wdata[PageW-1:0];
        RegCtrl: begin
          enable_q[acc_region] <= node_req_i.wdata[EnableBit];
          dest_q[acc_region]   <= node_req_i.wdata[MaxNodeW-1:0];
        end
        default:  ;
      endcase
    end
  end

  logic             ack_q;
  logic             err_q;
  logic [DataW-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ack_reg
    if (!rst_ni) begin
      ack_q <= 1'b0;
      err_q <= 1'b0;
    end else begin
      ack_q <= node_req_i.req;
      err_q <= node_req_i.req && acc_err;
    end
  end

  always_ff @(posedge clk_i) begin : rdata_reg
    if (node_req_i.req) rdata_q <= node_req_i.write ? '0 : acc_rdata;
  end

  assign node_rsp_o.ack   = ack_q;
  assign node_rsp_o.err   = err_q;
  assign node_rsp_o.rdata = rdata_q;

  `ORI_ASSERT(AckFollowsReq, node_req_i.req |=> node_rsp_o.ack, clk_i, rst_ni)
  `ORI_ASSERT(AckOnlyAfterReq, node_rsp_o.ack |-> $past(node_req_i.req), clk_i, rst_ni)

endmodule
