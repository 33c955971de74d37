// ori_tb_regs_pkg: register and status-chain benches (regs_global, regs_chain_*,
// regs_chain_top_*). The bench's own table of the global registers, typed from the register
// specification ("Global registers"), never taken from the generated register block; node
// models, the software access class and the test classes:
//   ori_tb_node_model, ori_tb_router_node, ori_tb_ni_node, ori_tb_cnt_node,
//   ori_tb_link_node     node register port models
//   ori_tb_chain_sw      chain accesses through the node register window over an APB
//                        manager
//   ori_tb_global_test   regs_global: one ori_cfg instance
//   ori_tb_chain_test    regs_chain_*: ori_cfg with a chain of stops and node models
//   ori_tb_top_test      regs_chain_top_*: the chain of ori_noc_edge or ori_noc_hub
// Compile after dv/agents/apb (apb_agent.f) and dv/tb/common/ori_tb_util_pkg.sv.
package ori_tb_regs_pkg;

  import ori_apb_agent_pkg::*;

  // ------------------------------------------------------------------------------------------
  // Global registers (byte offsets) and fields
  // ------------------------------------------------------------------------------------------
  localparam bit [31:0] RegId = 32'h000;
  localparam bit [31:0] RegVersion = 32'h004;
  localparam bit [31:0] RegCfgTopo = 32'h008;
  localparam bit [31:0] RegCfgWidth = 32'h00C;
  localparam bit [31:0] RegCfgEp = 32'h010;
  localparam bit [31:0] RegCtrl = 32'h014;
  localparam bit [31:0] RegTimeoutLimit = 32'h018;
  localparam bit [31:0] RegTimeoutPrescale = 32'h01C;
  localparam bit [31:0] RegNodeErr = 32'h020;
  localparam bit [31:0] RegNodeErrAddr = 32'h024;
  localparam bit [31:0] RegIrqStatus = 32'h040;
  localparam bit [31:0] RegIrqEnable = 32'h044;
  localparam bit [31:0] RegIrqTest = 32'h048;
  localparam bit [31:0] RegSiTimeoutLimit = 32'h04C;
  localparam bit [31:0] RegCntCtrl = 32'h050;
  localparam bit [31:0] RegQuiesceReq = 32'h054;
  localparam bit [31:0] RegQuiesceAck = 32'h058;
  localparam bit [31:0] RegErrGroup = 32'h05C;
  // Node register window: 0x20000 + 0x1000 * router + node register offset
  localparam bit [31:0] WindowBase = 32'h0002_0000;

  // The window ends at 0x3FFFF: the block decodes 18 address bits; every other address inside
  // or beyond the block answers PSLVERR alike.
  localparam int unsigned BlockAddrW = 18;
  localparam int unsigned NumMapped = 18;
  localparam int unsigned NumUnmapped = 12;
  localparam bit [31:0] MappedRegs[NumMapped] = '{
      RegId,
      RegVersion,
      RegCfgTopo,
      RegCfgWidth,
      RegCfgEp,
      RegCtrl,
      RegTimeoutLimit,
      RegTimeoutPrescale,
      RegNodeErr,
      RegNodeErrAddr,
      RegIrqStatus,
      RegIrqEnable,
      RegIrqTest,
      RegSiTimeoutLimit,
      RegCntCtrl,
      RegQuiesceReq,
      RegQuiesceAck,
      RegErrGroup
  };
  // The removed CHAIN_CMD .. CHAIN_CLEAR offsets among them, and the gap below the window.
  localparam bit [31:0] UnmappedRegs[NumUnmapped] = '{
      32'h028,
      32'h02C,
      32'h030,
      32'h034,
      32'h038,
      32'h03C,
      32'h060,
      32'h064,
      32'h070,
      32'h07C,
      32'h080,
      32'h1_FFFC
  };

  localparam bit [31:0] IdValue = 32'h4F52494E;  // ASCII "ORIN"
  localparam bit [31:0] VersionValue = 32'h0002_0000;  // major 2, minor 0
  localparam bit [31:0] CtrlMask = 32'h0000_0003;
  localparam bit [31:0] CtrlReset = 32'h0000_0003;
  localparam int unsigned CtrlClkgateEn = 0;
  localparam int unsigned CtrlErrReportEn = 1;
  localparam bit [31:0] TimeoutMask = 32'h0000_FFFF;  // TIMEOUT_LIMIT, TIMEOUT_PRESCALE [15:0]
  localparam bit [31:0] TimeoutLimitReset = 32'd1024;
  localparam bit [31:0] TimeoutPrescaleReset = 32'd63;  // a tick every 64 cycles
  // NODE_ERR flags (write 1 to clear) and NODE_ERR_ADDR fields
  localparam bit [31:0] NodeErrMask = 32'h0000_000F;
  localparam bit [31:0] NodeErrNode = 32'h0000_0001;  // a node or its stop answered err
  localparam bit [31:0] NodeErrTimeout = 32'h0000_0002;  // no answer within the time-out
  localparam bit [31:0] NodeErrUnanswered = 32'h0000_0004;  // no stop took the request
  localparam bit [31:0] NodeErrStrobe = 32'h0000_0008;  // a write with a byte strobe clear
  localparam bit [31:0] IrqMask = 32'h0000_0003;  // [0] error, [1] timeout
  localparam bit [31:0] SiTimeoutLimitReset = 32'd512;  // half the MI's 1024
  localparam bit [31:0] CntCtrlMask = 32'h0000_0003;  // enable, freeze stored; clear a pulse
  localparam bit [31:0] CntCtrlReset = 32'h0000_0001;  // enable 1, freeze 0
  localparam int unsigned CntEnable = 0;
  localparam int unsigned CntFreeze = 1;
  localparam int unsigned CntClear = 2;

  // Chain node offsets: NI (error-log node) 0x000, router 0x400, counter node 0x800 - 0xBFF,
  // from 0xC00 up err from the stop
  localparam bit [11:0] RouterBase = 12'h400;
  localparam bit [11:0] CntBase = 12'h800;
  localparam bit [11:0] NodeEnd = 12'hC00;

  // Counter node registers (register specification, "Performance counters")
  localparam bit [11:0] CntPortBusy = 12'h800;  // + 16 * p
  localparam bit [11:0] CntPortFlits = 12'h804;  // + 16 * p
  localparam bit [11:0] CntPortStall = 12'h808;  // + 16 * p
  localparam bit [11:0] CntPortNone = 12'h80C;  // + 16 * p: reads 0
  localparam bit [11:0] CntGated = 12'h850;
  localparam bit [11:0] CntNiInj = 12'h860;  // + 4 * c
  localparam bit [11:0] CntNiEj = 12'h870;  // + 4 * c
  localparam bit [11:0] CntMiRdCount = 12'h880;
  localparam bit [11:0] CntMiRdLatSum = 12'h884;
  localparam bit [11:0] CntMiRdLatMax = 12'h888;
  localparam bit [11:0] CntMiWrCount = 12'h88C;
  localparam bit [11:0] CntMiWrLatSum = 12'h890;
  localparam bit [11:0] CntMiWrLatMax = 12'h894;
  localparam bit [11:0] CntNiStatus = 12'h8A0;
  localparam bit [11:0] CntNiFencedCnt = 12'h8A4;
  localparam bit [11:0] CntNiCtrl = 12'h8A8;

  // Counter-node word kinds: a read-only register (read 0 without traffic), the write-only
  // NI_CTRL (reads 0), or no register (err, without effect).
  localparam int unsigned CntWordRo = 0;
  localparam int unsigned CntWordWo = 1;
  localparam int unsigned CntWordNone = 2;

  // Configuration readback numbers of one configuration.
  typedef struct {
    int unsigned topo;
    int unsigned routing;
    int unsigned routers;
    int unsigned mesh_x;
    int unsigned mesh_y;
    int unsigned flit_w;
    int unsigned axi_data_w;
    int unsigned vc_depth;
    int unsigned ring_size;
    int unsigned ep;
    int unsigned mi;
    int unsigned si;
    bit          link_retry;
  } ori_tb_cfg_expect_t;

  // The configuration readback expected of a shipped configuration, typed from the
  // architecture ("Configurations and parameters"): edge-compute 4x4 mesh, routers 0-15, XY or
  // YX, 64-bit flit payload and AXI data, 3 VCs x 6 flits, MIs at routers 0-7, SIs at 8-15, no
  // ring; sensor hub: ring of 4 bridged to a 2x2 mesh (8 routers), up-down, 32-bit flits and
  // AXI data, 3 VCs x 4 flits, MIs at 1, 2, 5, SIs at 3, 6, 7; the link layer with retry on
  // the edge fabric only (link document, "Configuration").
  function automatic ori_tb_cfg_expect_t ori_tb_cfg_expect(bit hub, bit yx);
    ori_tb_cfg_expect_t exp;
    if (hub) begin
      exp = '{
          topo: 2,
          routing: 2,
          routers: 8,
          mesh_x: 2,
          mesh_y: 2,
          flit_w: 32,
          axi_data_w: 32,
          vc_depth: 4,
          ring_size: 4,
          ep: 6,
          mi: 3,
          si: 3,
          link_retry: 1'b0
      };
    end else begin
      exp = '{
          topo: 0,
          routing: yx ? 1 : 0,
          routers: 16,
          mesh_x: 4,
          mesh_y: 4,
          flit_w: 64,
          axi_data_w: 64,
          vc_depth: 6,
          ring_size: 0,
          ep: 16,
          mi: 8,
          si: 8,
          link_retry: 1'b1
      };
    end
    return exp;
  endfunction

  // The endpoint kind of router r in the same table: 0 no endpoint, 1 MI, 2 SI.
  function automatic int unsigned ori_tb_router_kind(bit hub, int unsigned r);
    if (hub) begin
      unique case (r)
        1, 2, 5: return 1;
        3, 6, 7: return 2;
        default: return 0;
      endcase
    end
    return (r < 8) ? 1 : 2;
  endfunction

  // One access seen at a node register port.
  typedef struct {
    bit                          write;
    bit [ori_pkg::NodeAddrW-1:0] addr;
    bit [ori_pkg::NodeDataW-1:0] wdata;
    bit [ori_pkg::NodeDataW-1:0] rdata;
    bit                          err;
    int unsigned                 req_cycle;
    int unsigned                 ack_cycle;
  } ori_tb_node_access_t;

  // One word seen on a chain link.
  typedef struct {
    ori_pkg::chain_t word;
    int unsigned     cycle;
  } ori_tb_chain_obs_t;

  // paddr[1:0] select no register; a node index has 5 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit [31:0] reg_offset(bit [31:0] addr);
    return {addr[31:2], 2'b00};
  endfunction

  function automatic bit is_mapped(bit [31:0] offset);
    for (int unsigned i = 0; i < NumMapped; i++) begin
      if (MappedRegs[i] == offset) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string reg_name(bit [31:0] offset);
    unique case (offset)
      RegId:              return "ID";
      RegVersion:         return "VERSION";
      RegCfgTopo:         return "CFG_TOPO";
      RegCfgWidth:        return "CFG_WIDTH";
      RegCfgEp:           return "CFG_EP";
      RegCtrl:            return "CTRL";
      RegTimeoutLimit:    return "TIMEOUT_LIMIT";
      RegTimeoutPrescale: return "TIMEOUT_PRESCALE";
      RegNodeErr:         return "NODE_ERR";
      RegNodeErrAddr:     return "NODE_ERR_ADDR";
      RegIrqStatus:       return "IRQ_STATUS";
      RegIrqEnable:       return "IRQ_ENABLE";
      RegIrqTest:         return "IRQ_TEST";
      RegSiTimeoutLimit:  return "SI_TIMEOUT_LIMIT";
      RegCntCtrl:         return "CNT_CTRL";
      RegQuiesceReq:      return "QUIESCE_REQ";
      RegQuiesceAck:      return "QUIESCE_ACK";
      RegErrGroup:        return "ERR_GROUP";
      default:            return $sformatf("0x%03h", offset);
    endcase
  endfunction

  function automatic bit [31:0] strb_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Kind of a word-aligned counter-node offset (0x800 - 0xBFF) by the specification's table;
  // an offset that is not word-aligned is no register.
  function automatic int unsigned cnt_word_kind(bit [11:0] offset);
    if (offset < CntBase || offset >= NodeEnd || offset[1:0] != 2'b00) return CntWordNone;
    if (offset < 12'h850) return CntWordRo;  // ports 0 - 4: busy, flits, stall, +0xC
    if (offset == CntGated) return CntWordRo;
    if (offset inside {[12'h860 : 12'h868], [12'h870 : 12'h878]}) return CntWordRo;
    if (offset inside {[12'h880 : 12'h894]}) return CntWordRo;
    if (offset == CntNiStatus || offset == CntNiFencedCnt) return CntWordRo;
    if (offset == CntNiCtrl) return CntWordWo;
    return CntWordNone;
  endfunction

  // APB address of node register offset of router position node in the window.
  function automatic bit [31:0] window_addr(int unsigned node, bit [11:0] offset);
    return WindowBase | (32'(node & 31) << 12) | 32'(offset);
  endfunction

  // NODE_ERR_ADDR of a failed access: [11:0] offset, [20:16] node, [31] write.
  function automatic bit [31:0] node_err_addr_value(int unsigned node, bit [11:0] offset,
                                                    bit write);
    bit [31:0] value;
    value        = {20'h0, offset};
    value[20:16] = 5'(node);
    value[31]    = write;
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Test classes discard task outputs they do not compare (the read data of a write, an err
  // already checked through CHAIN_STATUS) and set fields of each other's objects, which the
  // linter's use and driver analysis does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  `include "ori_tb_node_model.svh"
  `include "ori_tb_router_node.svh"
  `include "ori_tb_ni_node.svh"
  `include "ori_tb_cnt_node.svh"
  `include "ori_tb_link_node.svh"
  `include "ori_tb_chain_sw.svh"
  `include "ori_tb_global_test.svh"
  `include "ori_tb_chain_test.svh"
  `include "ori_tb_top_test.svh"
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
