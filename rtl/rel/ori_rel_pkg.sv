// ori_rel_pkg: constants and structs of the reliability unit's error log node (reliability
// document, "Error log node" and "Error injection"): log port numbering, counter kinds, node
// register offsets and fields, the capture record and the summary chain word; and the word
// offsets of the counter node (register document, "Performance counters").
// No logic; constants and one constant function only.
package ori_rel_pkg;

  // ------------------------------------------------------------------------------------------
  // Log ports: router input ports 0 .. NumPorts-1 (ori_pkg::port_e), then the NI flit port.
  // The same numbering serves the injection ports (router output ports, NI injection port).
  // ------------------------------------------------------------------------------------------
  localparam int unsigned NumLogPorts = ori_pkg::NumPorts + 1;
  localparam int unsigned LogPortNi = ori_pkg::NumPorts;
  localparam int unsigned LogPortW = 3;

  // Error counters per log port, kind k counts err_type_e value k + 1 (header corrected,
  // header uncorrectable, payload corrected, payload uncorrectable, route, VC mismatch).
  localparam int unsigned NumCntKinds = 6;
  localparam int unsigned CntW = 16;
  // NI event counters, one per ni_evt_t bit, k = bit position from the least significant.
  localparam int unsigned NumNiEvt = $bits(ori_pkg::ni_evt_t);

  function automatic ori_pkg::err_type_e cnt_kind(input int unsigned k);
    return ori_pkg::err_type_e'(k + 1);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Node register map, offsets 0x200 - 0x3FF of a chain stop (32-bit registers). An offset is
  // split into blocks of 32 bytes (offset[9:5]) and a word within the block (offset[4:2]).
  // ------------------------------------------------------------------------------------------
  localparam int unsigned BlockW = 5;  // offset[9:5]
  localparam int unsigned WordW = 3;  // offset[4:2]
  localparam int unsigned BlockLsb = 5;
  localparam int unsigned WordLsb = 2;

  // Offsets below MiLimit go to the MI, MiLimit .. LogLimit-1 are this node's.
  localparam logic [ori_pkg::NodeAddrW-1:0] MiLimit = 12'h200;
  localparam logic [ori_pkg::NodeAddrW-1:0] LogLimit = 12'h400;

  // Block 0x200 - 0x21F: status, clear and capture.
  localparam logic [BlockW-1:0] BlockCtrl = 5'h10;
  localparam logic [WordW-1:0] WordStatus = 3'd0;  // 0x200 ERR_STATUS
  localparam logic [WordW-1:0] WordClear = 3'd1;  // 0x204 ERR_CLEAR
  localparam logic [WordW-1:0] WordCapKind = 3'd2;  // 0x208 ERR_CAP_KIND
  localparam logic [WordW-1:0] WordCapInfo = 3'd3;  // 0x20C ERR_CAP_INFO
  localparam logic [WordW-1:0] WordCapNi = 3'd4;  // 0x210 ERR_CAP_NI
  // Blocks 0x220 - 0x2DF: error counters, block BlockCnt0 + port, word = kind.
  localparam logic [BlockW-1:0] BlockCnt0 = 5'h11;
  // Block 0x2E0 - 0x2FF: NI event counters, word = ni_evt_t bit.
  localparam logic [BlockW-1:0] BlockNiCnt = 5'h17;
  // Block 0x3C0 - 0x3DF: NI event counters NiCntBlock0Words and up (the AXI5 events),
  // word = ni_evt_t bit - NiCntBlock0Words.
  localparam logic [BlockW-1:0] BlockNiCnt1 = 5'h1E;
  localparam int unsigned NiCntBlock0Words = 8;
  // Blocks 0x300 - 0x3BF: injection registers, block BlockInj0 + port.
  localparam logic [BlockW-1:0] BlockInj0 = 5'h18;
  localparam logic [WordW-1:0] WordInjCtrl = 3'd0;  // INJ_CTRL
  localparam logic [WordW-1:0] WordInjHdr = 3'd1;  // INJ_HDR_MASK
  localparam logic [WordW-1:0] WordInjPl0 = 3'd2;  // INJ_PL_MASK0 .. INJ_PL_MASK3
  localparam int unsigned NumInjPlWords = ori_pkg::InjPlMaskW / ori_pkg::NodeDataW;

  // ERR_STATUS bits: 0 .. 3 write-1-to-clear, 4 read-only (the link log's status)
  localparam int unsigned StatusCapBit = 0;
  localparam int unsigned StatusOverflowBit = 1;
  localparam int unsigned StatusCntOvfBit = 2;
  localparam int unsigned StatusTimeoutBit = 3;
  localparam int unsigned StatusLinkBit = 4;
  // ERR_CLEAR bit (bit 0 has no effect)
  localparam int unsigned ClearCntBit = 1;
  // ERR_CAP_KIND fields
  localparam int unsigned CapKindLsb = 0;
  localparam int unsigned CapPortLsb = 4;
  localparam int unsigned CapVcLsb = 8;
  // ERR_CAP_INFO fields
  localparam int unsigned CapSyndLsb = 0;
  localparam int unsigned CapSrcLsb = 16;
  localparam int unsigned CapDstLsb = 24;
  // ERR_CAP_KIND reads CapKindNi when the capture is an NI event.
  localparam logic [2:0] CapKindNi = 3'd7;

  // INJ_CTRL, as the register's low bits: [4] site (pre), [3:2] VC, [1] every, [0] arm.
  typedef struct packed {
    logic       pre;
    logic [1:0] vc;
    logic       every;
    logic       arm;
  } inj_ctrl_t;

  // ------------------------------------------------------------------------------------------
  // Capture record (ERR_CAP_KIND, ERR_CAP_INFO, ERR_CAP_NI)
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]                   kind;      // err_type_e, or CapKindNi
    logic [LogPortW-1:0]          port;      // log port
    logic [ori_pkg::MaxVcW-1:0]   vc;        // physical VC
    logic [ori_pkg::MaxSyndW-1:0] syndrome;
    logic [ori_pkg::MaxNodeW-1:0] src;
    logic [ori_pkg::MaxNodeW-1:0] dst;
    ori_pkg::ni_evt_t             ni;        // capturing NI event bits (NI captures only)
  } cap_t;

  // ------------------------------------------------------------------------------------------
  // Counter node (chain offsets 0x800 - 0xBFF): 32-bit registers, word = offset[9:2].
  // ------------------------------------------------------------------------------------------
  localparam int unsigned CntValW = 32;  // counters and latency sums
  localparam int unsigned CntWordW = 8;  // offset[9:2]
  localparam int unsigned CntWordLsb = 2;
  localparam logic [1:0] CntSpace = 2'b10;  // offset[11:10] of the counter node
  // Per router output port p: word 4p + item (busy, flits, stall; item 3 reads 0).
  localparam int unsigned CntPortItems = 4;
  localparam int unsigned CntItemBusy = 0;
  localparam int unsigned CntItemFlit = 1;
  localparam int unsigned CntItemStall = 2;
  localparam int unsigned CntWordGated = 'h14;  // 0x850 GATED_CYCLES
  localparam int unsigned CntWordNiInj0 = 'h18;  // 0x860 + 4c NI_INJ_FLITS
  localparam int unsigned CntWordNiEj0 = 'h1C;  // 0x870 + 4c NI_EJ_FLITS
  localparam int unsigned CntWordMiRdCount = 'h20;  // 0x880
  localparam int unsigned CntWordMiRdLatSum = 'h21;  // 0x884
  localparam int unsigned CntWordMiRdLatMax = 'h22;  // 0x888
  localparam int unsigned CntWordMiWrCount = 'h23;  // 0x88C
  localparam int unsigned CntWordMiWrLatSum = 'h24;  // 0x890
  localparam int unsigned CntWordMiWrLatMax = 'h25;  // 0x894
  localparam int unsigned CntWordNiStatus = 'h28;  // 0x8A0 NI_STATUS
  localparam int unsigned CntWordNiFenced = 'h29;  // 0x8A4 NI_FENCED_CNT
  localparam int unsigned CntWordNiCtrl = 'h2A;  // 0x8A8 NI_CTRL
  localparam int unsigned CntNumWords = CntWordNiCtrl + 1;  // words 0x800 .. 0x8A8
  // NI_STATUS bits and the NI_CTRL bit
  localparam int unsigned NiStatusQreqBit = 0;
  localparam int unsigned NiStatusQackBit = 1;
  localparam int unsigned NiStatusFencedBit = 2;
  localparam int unsigned NiCtrlFenceClearBit = 0;

  // ------------------------------------------------------------------------------------------
  // Link-layer log (chain offsets 0xC00 - 0xFFF, reliability document, "Link-layer log"):
  // blocks of 32 bytes (offset[9:5]) and words (offset[4:2]), as the error log; injection
  // registers in blocks of 16 bytes per port (offset[9:4]) and words (offset[3:2]).
  // ------------------------------------------------------------------------------------------
  localparam logic [1:0] LinkSpace = 2'b11;  // offset[11:10] of the link log
  localparam logic [BlockW-1:0] LinkBlockCtrl = 5'h00;  // 0xC00 - 0xC1F
  localparam logic [WordW-1:0] LinkWordStatus = 3'd0;  // 0xC00 LINK_STATUS
  localparam logic [WordW-1:0] LinkWordFailed = 3'd1;  // 0xC04 LINK_FAILED
  localparam logic [WordW-1:0] LinkWordCap = 3'd2;  // 0xC08 LINK_CAP
  localparam logic [WordW-1:0] LinkWordClear = 3'd3;  // 0xC0C LINK_CLEAR
  localparam logic [BlockW-1:0] LinkBlockCnt0 = 5'h02;  // 0xC40 + 32p LINK_CNT
  localparam int unsigned LinkInjBlockW = 6;  // offset[9:4]
  localparam int unsigned LinkInjWordW = 2;  // offset[3:2]
  localparam int unsigned LinkInjBlockLsb = 4;
  localparam logic [LinkInjBlockW-1:0] LinkBlockInj0 = 6'h10;  // 0xD00 + 16p
  localparam logic [LinkInjWordW-1:0] LinkWordInjCtrl = 2'd0;  // LINK_INJ_CTRL
  localparam logic [LinkInjWordW-1:0] LinkWordInjFwd = 2'd1;  // LINK_INJ_FWD
  localparam logic [LinkInjWordW-1:0] LinkWordInjBwd = 2'd2;  // LINK_INJ_BWD

  // Link counters per log port, word k of the port's block.
  localparam int unsigned NumLinkCnt = 7;
  localparam int unsigned LinkCntCtrl = 0;  // receiver: control-word check failed
  localparam int unsigned LinkCntSeq = 1;  // receiver: sequence error
  localparam int unsigned LinkCntHdr = 2;  // receiver: uncorrectable header
  localparam int unsigned LinkCntPl = 3;  // receiver: uncorrectable payload
  localparam int unsigned LinkCntBwd = 4;  // sender: backward-word check failed
  localparam int unsigned LinkCntRetry = 5;  // sender: replay started
  localparam int unsigned LinkCntReplay = 6;  // sender: flit sent again

  // LINK_STATUS bits (write-1-to-clear) and the LINK_CLEAR bit
  localparam int unsigned LinkStatusCapBit = 0;
  localparam int unsigned LinkStatusOverflowBit = 1;
  localparam int unsigned LinkStatusCntOvfBit = 2;
  localparam int unsigned LinkStatusFailedBit = 3;
  localparam int unsigned LinkClearCntBit = 0;
  // LINK_CAP fields
  localparam int unsigned LinkCapKindLsb = 0;
  localparam int unsigned LinkCapPortLsb = 4;
  localparam int unsigned LinkCapExpLsb = 16;
  localparam int unsigned LinkCapRcvLsb = 24;

  // LINK_INJ_CTRL, as the register's low bits.
  typedef struct packed {
    logic bwd_every;
    logic bwd_arm;
    logic fwd_every;
    logic fwd_arm;
  } link_inj_ctrl_t;

  // Link capture record (LINK_CAP)
  typedef struct packed {
    ori_pkg::link_err_e              kind;
    logic [LogPortW-1:0]             port;
    logic [ori_pkg::MaxLinkSeqW-1:0] exp_seq;
    logic [ori_pkg::MaxLinkSeqW-1:0] rcv_seq;
  } link_cap_t;

  // ------------------------------------------------------------------------------------------
  // Summary chain word: bit 0 error, bit 1 timeout, as IRQ_STATUS; group bit r set while
  // ERR_STATUS of router position r is nonzero (ERR_GROUP).
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [ori_pkg::MaxRouters-1:0] group;
    logic                           timeout;
    logic                           error;
  } sum_t;

endpackage
