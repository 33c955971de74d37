// ori_link_receiver_fv: SymbiYosys harness of ori_link_receiver on the sensor-hub
// configuration with link_retry = 1 (Depth 4). Every input is free: the arriving word (any
// control codeword, any flit), hdr_bad_i, hdr_poison_i, leave_i, disc_i and the injection; the
// only
// assumption is a reset in the first cycle. The properties are those of
// ori_link_receiver_sva_chk. The receiver and the checker are instantiated once, here, for the
// proof (FORMAL: immediate form) and the simulation bench (concurrent form), so that both check
// the same statements; the outputs give a bench the receiver's outputs (the backward codeword
// in the low bits of bwd_lnk_o) and the checker's counts (zero under FORMAL).
`include "ori_typedef.svh"
`include "ori_fv_prop.svh"

module ori_link_receiver_fv (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic               [13:0] fwd_ctrl_i,
    input  logic               [54:0] fwd_flit_i,
    input  logic                      hdr_bad_i,
    input  logic                      hdr_poison_i,
    input  logic               [ 2:0] leave_i,
    input  logic               [ 2:0] disc_i,
    input  ori_pkg::link_inj_t        inj_i,
    // Receiver outputs and checker counts
    output logic                      acc_o,
    output logic               [31:0] bwd_lnk_o,
    output logic                      fire_o,
    output ori_pkg::link_evt_t        evt_o,
    output logic                      busy_o,
    output int unsigned               accepted_o,
    output int unsigned               nacks_o,
    output int unsigned               marked_o
);

  function automatic ori_pkg::cfg_t retry_cfg();
    ori_pkg::cfg_t c;
    c            = ori_cfg_pkg::HubCfg;
    c.link_retry = 1'b1;
    return c;
  endfunction

  localparam ori_pkg::cfg_t Cfg = retry_cfg();

  `ORI_TYPEDEF_NOC(fv, Cfg)

  localparam int unsigned FlitW = $bits(fv_flit_t);
  localparam int unsigned CtrlW = $bits(fv_link_fwd_t) - FlitW;
  localparam int unsigned BwdW = $bits(fv_link_bwd_t) - 3;

  fv_link_fwd_t fwd;
  fv_link_bwd_t bwd;

  assign bwd_lnk_o = 32'(bwd.lnk);

  always_comb begin : fwd_word
    fwd                  = '0;
    {fwd.lnk, fwd.valid} = fwd_ctrl_i[CtrlW-1:0];
    fwd.flit             = fv_flit_t'(fwd_flit_i[FlitW-1:0]);
  end

  ori_link_receiver #(
      .Cfg       (Cfg),
      .Depth     (Cfg.vc_depth),
      .flit_t    (fv_flit_t),
      .link_fwd_t(fv_link_fwd_t),
      .link_bwd_t(fv_link_bwd_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_fwd_i       (fwd),
      .hdr_bad_i      (hdr_bad_i),
      .hdr_poison_i   (hdr_poison_i),
      .acc_o,
      .leave_i        (leave_i),
      .disc_i         (disc_i),
      .in_bwd_o       (bwd),
      .link_inj_i     (inj_i),
      .link_inj_fire_o(fire_o),
      .evt_o,
      .busy_o
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)
`endif

  ori_link_receiver_sva_chk #(
      .NumVc(3),
      .SeqW (3),
      .CredW(3),
      .PlK  (Cfg.flit_data_w),
      .FlitW(FlitW),
      .CtrlW(CtrlW),
      .BwdW (BwdW)
  ) u_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fwd_ctrl_i  (fwd_ctrl_i[CtrlW-1:0]),
      .fwd_flit_i  (fwd.flit),
      .hdr_bad_i   (hdr_bad_i),
      .hdr_poison_i(hdr_poison_i),
      .acc_i       (acc_o),
      .leave_i     (leave_i),
      .disc_i      (disc_i),
      .bwd_i       (bwd.lnk),
      .bwd_arm_i   (inj_i.bwd_arm),
      .bwd_fire_i  (fire_o),
      .evt_i       (evt_o),
      .accepted_o,
      .nacks_o,
      .marked_o
  );

endmodule
