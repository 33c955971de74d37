// ori_link_receiver_fv: SymbiYosys harness of ori_link_receiver on the sensor-hub
// configuration with link_retry = 1 (Depth 4). Every input is free: the arriving word (any
// control codeword, any flit), hdr_bad_i, leave_i, disc_i and the injection; the only
// assumption is a reset in the first cycle. The properties are those of
// ori_link_receiver_sva_chk, instantiated here in their immediate form, so that the proof and
// the simulation bench check the same statements.
`include "ori_typedef.svh"
`include "ori_fv_prop.svh"

module ori_link_receiver_fv (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic               [11:0] fwd_ctrl_i,
    input logic               [54:0] fwd_flit_i,
    input logic                      hdr_bad_i,
    input logic               [ 2:0] leave_i,
    input logic               [ 2:0] disc_i,
    input ori_pkg::link_inj_t        inj_i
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

  fv_link_fwd_t       fwd;
  fv_link_bwd_t       bwd;
  logic               acc;
  logic               fire;
  ori_pkg::link_evt_t evt;
  logic               busy;
  int unsigned        accepted;
  int unsigned        nacks;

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
      .acc_o          (acc),
      .leave_i        (leave_i),
      .disc_i         (disc_i),
      .in_bwd_o       (bwd),
      .link_inj_i     (inj_i),
      .link_inj_fire_o(fire),
      .evt_o          (evt),
      .busy_o         (busy)
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)

  ori_link_receiver_sva_chk #(
      .NumVc(3),
      .SeqW (3),
      .CredW(3),
      .PlK  (Cfg.flit_data_w),
      .FlitW(FlitW),
      .CtrlW(CtrlW),
      .BwdW (BwdW)
  ) u_chk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .fwd_ctrl_i(fwd_ctrl_i[CtrlW-1:0]),
      .fwd_flit_i(fwd.flit),
      .hdr_bad_i (hdr_bad_i),
      .acc_i     (acc),
      .leave_i   (leave_i),
      .disc_i    (disc_i),
      .bwd_i     (bwd.lnk),
      .bwd_arm_i (inj_i.bwd_arm),
      .bwd_fire_i(fire),
      .evt_i     (evt),
      .accepted_o(accepted),
      .nacks_o   (nacks)
  );
`endif

endmodule
