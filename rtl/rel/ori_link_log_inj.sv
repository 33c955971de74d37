// ori_link_log_inj: link control-wire injection registers of one link-layer log (reliability
// document, "Link-layer log"). Per present log port p (router ports 0 .. NumPorts-1, then the
// NI flit port) LINK_INJ_CTRL {bwd_every, bwd_arm, fwd_every, fwd_arm}, LINK_INJ_FWD and
// LINK_INJ_BWD, driven onto inj_o[p] as ori_pkg::link_inj_t. Registers of absent ports are
// not built: they read zero and ignore writes.
// Writes: wr_i for one cycle with the port and word, taking effect from the next cycle.
// fwd_fire_i[p] / bwd_fire_i[p] are the link layer's pulses for a flipped forward control
// word or backward word, combinational in the cycle the word enters its link register; each
// clears its arm at the end of that cycle unless its every bit is set. A write in the same
// cycle wins. Read: rd_data_o is combinational from the port and word. Registers reset to 0.
`include "ori_assert.svh"

module ori_link_log_inj #(
    parameter  logic        [ori_rel_pkg::NumLogPorts-1:0] PortEn      = '1,
    localparam int unsigned                                NumLogPorts = ori_rel_pkg::NumLogPorts,
    localparam int unsigned                                LogPortW    = ori_rel_pkg::LogPortW,
    localparam int unsigned                                WordW       = ori_rel_pkg::LinkInjWordW,
    localparam int unsigned                                DataW       = ori_pkg::NodeDataW
) (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Register write
    input  logic                                 wr_i,
    input  logic               [   LogPortW-1:0] wr_port_i,
    input  logic               [      WordW-1:0] wr_word_i,
    input  logic               [      DataW-1:0] wr_data_i,
    // Register read (combinational)
    input  logic               [   LogPortW-1:0] rd_port_i,
    input  logic               [      WordW-1:0] rd_word_i,
    output logic               [      DataW-1:0] rd_data_o,
    // Injection controls and fire pulses, per log port
    output ori_pkg::link_inj_t [NumLogPorts-1:0] inj_o,
    input  logic               [NumLogPorts-1:0] fwd_fire_i,
    input  logic               [NumLogPorts-1:0] bwd_fire_i
);

  localparam int unsigned MaskW = ori_pkg::LinkInjMaskW;
  localparam int unsigned CtrlW = $bits(ori_rel_pkg::link_inj_ctrl_t);

  `ORI_ASSERT_INIT(MaskOneWord, MaskW == DataW)
  `ORI_ASSERT_INIT(PortsFitField, NumLogPorts <= (1 << LogPortW))

  // Stored fields of every port, zero at absent ports (for the read mux).
  ori_rel_pkg::link_inj_ctrl_t [NumLogPorts-1:0]            ctrl;
  logic                        [NumLogPorts-1:0][MaskW-1:0] fwd_mask;
  logic                        [NumLogPorts-1:0][MaskW-1:0] bwd_mask;

  for (genvar p = 0; p < NumLogPorts; p++) begin : g_port
    if (PortEn[p]) begin : g_present
      ori_rel_pkg::link_inj_ctrl_t             ctrl_q;
      ori_rel_pkg::link_inj_ctrl_t             ctrl_d;
      logic                        [MaskW-1:0] fwd_mask_q;
      logic                        [MaskW-1:0] bwd_mask_q;
      logic                                    port_wr;

      assign port_wr = wr_i && (wr_port_i == LogPortW'(p));

      // A write wins over a fire pulse of the same cycle; a fire without every clears its arm.
      always_comb begin : ctrl_next
        ctrl_d = ctrl_q;
        if (fwd_fire_i[p] && !ctrl_q.fwd_every) ctrl_d.fwd_arm = 1'b0;
        if (bwd_fire_i[p] && !ctrl_q.bwd_every) ctrl_d.bwd_arm = 1'b0;
        if (port_wr && (wr_word_i == ori_rel_pkg::LinkWordInjCtrl)) begin
          ctrl_d = ori_rel_pkg::link_inj_ctrl_t'(wr_data_i[CtrlW-1:0]);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin : inj_reg
        if (!rst_ni) begin
          ctrl_q     <= '0;
          fwd_mask_q <= '0;
          bwd_mask_q <= '0;
        end else begin
          ctrl_q <= ctrl_d;
          if (port_wr && (wr_word_i == ori_rel_pkg::LinkWordInjFwd)) fwd_mask_q <= wr_data_i;
          if (port_wr && (wr_word_i == ori_rel_pkg::LinkWordInjBwd)) bwd_mask_q <= wr_data_i;
        end
      end

      always_comb begin : inj_out
        inj_o[p]          = '0;
        inj_o[p].fwd_arm  = ctrl_q.fwd_arm;
        inj_o[p].fwd_mask = fwd_mask_q;
        inj_o[p].bwd_arm  = ctrl_q.bwd_arm;
        inj_o[p].bwd_mask = bwd_mask_q;
      end

      assign ctrl[p]     = ctrl_q;
      assign fwd_mask[p] = fwd_mask_q;
      assign bwd_mask[p] = bwd_mask_q;
    end else begin : g_absent
      assign inj_o[p]    = '0;
      assign ctrl[p]     = '0;
      assign fwd_mask[p] = '0;
      assign bwd_mask[p] = '0;

      logic unused_fire;
      assign unused_fire = fwd_fire_i[p] ^ bwd_fire_i[p];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read mux: port select, then the word of that port.
  // ------------------------------------------------------------------------------------------
  ori_rel_pkg::link_inj_ctrl_t             rd_ctrl;
  logic                        [MaskW-1:0] rd_fwd_mask;
  logic                        [MaskW-1:0] rd_bwd_mask;

  always_comb begin : read_port
    rd_ctrl     = '0;
    rd_fwd_mask = '0;
    rd_bwd_mask = '0;
    for (int unsigned p = 0; p < NumLogPorts; p++) begin
      if (rd_port_i == LogPortW'(p)) begin
        rd_ctrl     = ctrl[p];
        rd_fwd_mask = fwd_mask[p];
        rd_bwd_mask = bwd_mask[p];
      end
    end
  end

  always_comb begin : read_word
    rd_data_o = '0;
    unique case (rd_word_i)
      ori_rel_pkg::LinkWordInjCtrl: rd_data_o = DataW'(rd_ctrl);
      ori_rel_pkg::LinkWordInjFwd:  rd_data_o = rd_fwd_mask;
      ori_rel_pkg::LinkWordInjBwd:  rd_data_o = rd_bwd_mask;
      default:                      rd_data_o = '0;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumLogPorts; p++) begin : g_assert
    if (PortEn[p]) begin : g_present_assert
      // The link layer flips a word only while armed.
      `ORI_ASSERT(FwdFireOnlyArmed, fwd_fire_i[p] |-> inj_o[p].fwd_arm, clk_i, rst_ni)
      `ORI_ASSERT(BwdFireOnlyArmed, bwd_fire_i[p] |-> inj_o[p].bwd_arm, clk_i, rst_ni)
    end
  end

endmodule
