// ori_err_log_inj: error-injection registers of one error log node (reliability document,
// "Error injection"). Per present injection port p (router output ports 0 .. NumPorts-1, then
// the NI injection port) INJ_CTRL {pre, vc, every, arm}, INJ_HDR_MASK and INJ_PL_MASK0..3, driven
// onto inj_o[p] as ori_pkg::inj_t. Only the mask bits of the configuration's codeword widths
// are stored (the datapath ignores the others); the other bits read zero. Registers of absent
// ports are not built: they read zero and ignore writes.
// Writes: wr_i for one cycle with the port and word, taking effect from the next cycle.
// inj_fire_i[p] is the datapath's pulse for a flipped flit, combinational in the cycle the
// flit enters its link register (site 0) or is offered to the sender (site 1, pre); it clears
// arm at the end of that cycle unless every is set, so the flit of the next cycle is not
// flipped. A register write in the same cycle wins.
// Read: rd_data_o is combinational from the port and word. Registers reset to zero.
`include "ori_assert.svh"

module ori_err_log_inj #(
    parameter  ori_pkg::cfg_t                                Cfg         = ori_cfg_pkg::EdgeCfg,
    parameter  logic          [ori_rel_pkg::NumLogPorts-1:0] PortEn      = '1,
    localparam int unsigned                                  NumLogPorts = ori_rel_pkg::NumLogPorts,
    localparam int unsigned                                  LogPortW    = ori_rel_pkg::LogPortW,
    localparam int unsigned                                  WordW       = ori_rel_pkg::WordW,
    localparam int unsigned                                  DataW       = ori_pkg::NodeDataW
) (
    // Clock and reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Register write
    input  logic                            wr_i,
    input  logic          [   LogPortW-1:0] wr_port_i,
    input  logic          [      WordW-1:0] wr_word_i,
    input  logic          [      DataW-1:0] wr_data_i,
    // Register read (combinational)
    input  logic          [   LogPortW-1:0] rd_port_i,
    input  logic          [      WordW-1:0] rd_word_i,
    output logic          [      DataW-1:0] rd_data_o,
    // Injection controls and fire pulses, per injection port
    output ori_pkg::inj_t [NumLogPorts-1:0] inj_o,
    input  logic          [NumLogPorts-1:0] inj_fire_i
);

  localparam int unsigned HdrCwW = ori_pkg::hdr_chk_w(Cfg) + ori_pkg::hdr_w(Cfg);
  localparam int unsigned PlCwW = ori_pkg::pl_chk_w(Cfg) + Cfg.flit_data_w;
  localparam int unsigned HdrMaskW = ori_pkg::InjHdrMaskW;
  localparam int unsigned PlMaskW = ori_pkg::InjPlMaskW;
  localparam int unsigned NumPlWords = ori_rel_pkg::NumInjPlWords;
  localparam int unsigned CtrlW = $bits(ori_rel_pkg::inj_ctrl_t);

  `ORI_ASSERT_INIT(HdrCwFitsMask, HdrCwW <= HdrMaskW)
  `ORI_ASSERT_INIT(PlCwFitsMask, PlCwW <= PlMaskW)
  `ORI_ASSERT_INIT(HdrMaskOneWord, HdrMaskW == DataW)
  `ORI_ASSERT_INIT(PlMaskWords, NumPlWords * DataW == PlMaskW)
  `ORI_ASSERT_INIT(PortsFitField, NumLogPorts <= (1 << LogPortW))

  // Stored fields of every port, zero at absent ports (for the read mux).
  ori_rel_pkg::inj_ctrl_t [NumLogPorts-1:0]             ctrl;
  logic                   [NumLogPorts-1:0][HdrCwW-1:0] hdr_mask;
  logic                   [NumLogPorts-1:0][ PlCwW-1:0] pl_mask;

  for (genvar p = 0; p < NumLogPorts; p++) begin : g_port
    if (PortEn[p]) begin : g_present
      ori_rel_pkg::inj_ctrl_t               ctrl_q;
      ori_rel_pkg::inj_ctrl_t               ctrl_d;
      logic                   [ HdrCwW-1:0] hdr_mask_q;
      logic                   [  PlCwW-1:0] pl_mask_q;
      logic                   [PlMaskW-1:0] pl_mask_d;
      logic                                 port_wr;

      assign port_wr = wr_i && (wr_port_i == LogPortW'(p));

      // A write wins over the fire pulse of the same cycle; a fire without every clears arm.
      always_comb begin : ctrl_next
        ctrl_d = ctrl_q;
        if (inj_fire_i[p] && !ctrl_q.every) ctrl_d.arm = 1'b0;
        if (port_wr && (wr_word_i == ori_rel_pkg::WordInjCtrl)) begin
          ctrl_d = ori_rel_pkg::inj_ctrl_t'(wr_data_i[CtrlW-1:0]);
        end
      end

      // The payload mask as a 128-bit value with the addressed 32-bit word replaced.
      always_comb begin : pl_mask_next
        pl_mask_d = PlMaskW'(pl_mask_q);
        for (int unsigned w = 0; w < NumPlWords; w++) begin
          if (port_wr && (wr_word_i == ori_rel_pkg::WordInjPl0 + WordW'(w))) begin
            pl_mask_d[w*DataW+:DataW] = wr_data_i;
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin : inj_reg
        if (!rst_ni) begin
          ctrl_q     <= '0;
          hdr_mask_q <= '0;
          pl_mask_q  <= '0;
        end else begin
          ctrl_q <= ctrl_d;
          if (port_wr && (wr_word_i == ori_rel_pkg::WordInjHdr)) begin
            hdr_mask_q <= wr_data_i[HdrCwW-1:0];
          end
          pl_mask_q <= pl_mask_d[PlCwW-1:0];
        end
      end

      always_comb begin : inj_out
        inj_o[p]          = '0;
        inj_o[p].arm      = ctrl_q.arm;
        inj_o[p].vc       = $bits(inj_o[p].vc)'(ctrl_q.vc);
        inj_o[p].pre      = ctrl_q.pre;
        inj_o[p].hdr_mask = HdrMaskW'(hdr_mask_q);
        inj_o[p].pl_mask  = PlMaskW'(pl_mask_q);
      end

      assign ctrl[p]     = ctrl_q;
      assign hdr_mask[p] = hdr_mask_q;
      assign pl_mask[p]  = pl_mask_q;

      // Bits of the write data above the stored fields are not kept.
      logic unused_pl_mask_d;
      assign unused_pl_mask_d = ^pl_mask_d;
    end else begin : g_absent
      assign inj_o[p]    = '0;
      assign ctrl[p]     = '0;
      assign hdr_mask[p] = '0;
      assign pl_mask[p]  = '0;

      logic unused_fire;
      assign unused_fire = inj_fire_i[p];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read mux: port select, then the word of that port.
  // ------------------------------------------------------------------------------------------
  ori_rel_pkg::inj_ctrl_t                rd_ctrl;
  logic                   [HdrMaskW-1:0] rd_hdr_mask;
  logic                   [ PlMaskW-1:0] rd_pl_mask;

  always_comb begin : read_port
    rd_ctrl     = '0;
    rd_hdr_mask = '0;
    rd_pl_mask  = '0;
    for (int unsigned p = 0; p < NumLogPorts; p++) begin
      if (rd_port_i == LogPortW'(p)) begin
        rd_ctrl     = ctrl[p];
        rd_hdr_mask = HdrMaskW'(hdr_mask[p]);
        rd_pl_mask  = PlMaskW'(pl_mask[p]);
      end
    end
  end

  always_comb begin : read_word
    rd_data_o = '0;
    if (rd_word_i == ori_rel_pkg::WordInjCtrl) begin
      rd_data_o = DataW'(rd_ctrl);
    end else if (rd_word_i == ori_rel_pkg::WordInjHdr) begin
      rd_data_o = rd_hdr_mask;
    end
    for (int unsigned w = 0; w < NumPlWords; w++) begin
      if (rd_word_i == ori_rel_pkg::WordInjPl0 + WordW'(w)) begin
        rd_data_o = rd_pl_mask[w*DataW+:DataW];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumLogPorts; p++) begin : g_assert
    if (PortEn[p]) begin : g_present_assert
      // The datapath flips a flit only while armed.
      `ORI_ASSERT(FireOnlyArmed, inj_fire_i[p] |-> inj_o[p].arm, clk_i, rst_ni)
    end
  end

endmodule
