// Bench of ori_link_receiver_sva_chk in the harness ori_link_receiver_fv: the concurrent-assertion
// form of the ori_link_receiver formal properties, on the sensor-hub configuration with link_retry
// = 1 (depth 4). A random stimulus plays the sender: it keeps its own send pointer and generation,
// answers the receiver's NACKs (read from the backward word) by going back to the named number with
// the new generation after a random delay, sends flits and idle words with correct codewords, and
// flips random bits of the forward control codeword (1 to 3), the payload (2 bits) and hdr_bad_i in
// a few cycles; it also sets the marks pre_hdr and pre_pl of a flit word (encoded into its check
// bits) in a few cycles, and hdr_poison_i at random, so that errors that enter the link (link
// document) are seen beside link errors; leave_i and disc_i are random; link_inj_i.bwd_arm is set
// in a few cycles. Resets under traffic. Fails unless flits were accepted, NACKs were issued,
// every event kind of the receiver was seen, flits of the marked and poisoned cases were accepted,
// and no assertion failed.
`include "ori_typedef.svh"
`include "ori_link_code.svh"

module tb #(
    parameter int unsigned Cycles = 30000
);
  import ori_tb_util_pkg::*;

  function automatic ori_pkg::cfg_t retry_cfg();
    ori_pkg::cfg_t c;
    c            = ori_cfg_pkg::HubCfg;
    c.link_retry = 1'b1;
    return c;
  endfunction

  localparam ori_pkg::cfg_t Cfg = retry_cfg();
  localparam int unsigned NumVc = 3;
  localparam realtime ClkPeriod = 2ns;

  `ORI_TYPEDEF_NOC(tb, Cfg)

  localparam int unsigned FlitW = $bits(tb_flit_t);
  localparam int unsigned CtrlW = $bits(tb_link_fwd_t) - FlitW;
  localparam int unsigned BwdW = $bits(tb_link_bwd_t) - NumVc;
  localparam int unsigned PlK = Cfg.flit_data_w;
  localparam int unsigned PlCwW = PlK + ori_fv_chk_w(PlK);
  localparam int unsigned FwdK = 9;

  logic                           clk;
  logic                           rst_n;
  tb_link_fwd_t                   fwd;
  logic               [     31:0] bwd_lnk;
  logic                           hdr_bad;
  logic                           hdr_poison;
  logic                           acc;
  logic               [NumVc-1:0] leave;
  logic               [NumVc-1:0] disc;
  ori_pkg::link_inj_t             inj;
  logic                           fire;
  ori_pkg::link_evt_t             evt;
  logic                           busy;
  int unsigned                    accepted;
  int unsigned                    nacks;
  int unsigned                    marked;
  int unsigned                    kinds_seen [8];

  // The word on the wire: the control codeword {lnk, valid} and the flit, as the harness takes
  // them.
  ori_link_receiver_fv u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fwd_ctrl_i  (14'({fwd.lnk, fwd.valid})),
      .fwd_flit_i  (55'(fwd.flit)),
      .hdr_bad_i   (hdr_bad),
      .hdr_poison_i(hdr_poison),
      .leave_i     (leave),
      .disc_i      (disc),
      .inj_i       (inj),
      .acc_o       (acc),
      .bwd_lnk_o   (bwd_lnk),
      .fire_o      (fire),
      .evt_o       (evt),
      .busy_o      (busy),
      .accepted_o  (accepted),
      .nacks_o     (nacks),
      .marked_o    (marked)
  );

  function automatic logic [CtrlW-1:0] fwd_word(logic [NumVc-1:0] valid, logic [2:0] seq, logic gen,
                                                logic [1:0] marks);
    logic [      FwdK-1:0] data;
    logic [CtrlW-FwdK-1:0] chk;
    data = {marks, gen, seq, valid};
    chk  = '0;
    for (int unsigned i = 0; i < FwdK; i++)
    if (data[i]) chk ^= (CtrlW - FwdK)'(ori_fv_col(FwdK, i));
    return {chk, data};
  endfunction

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  initial ori_tb_watchdog(ClkPeriod * (Cycles + 1000));

  // The stimulus sender: send pointer snd, the oldest unacknowledged number base (from the
  // receiver's ACKs), generation sgen; a NACK of a new generation sends it back to the named
  // number after 0 to 3 cycles.
  initial begin
    logic        [      2:0] snd;
    logic                    sgen;
    logic                    arm_q;
    int                      nack_wait;
    logic        [      2:0] nack_seq;
    logic                    nack_gen;
    logic        [NumVc-1:0] valid;
    logic        [CtrlW-1:0] ctrl;
    int unsigned             errors;
    errors     = 0;
    rst_n      = 1'b0;
    fwd        = '0;
    hdr_bad    = 1'b0;
    hdr_poison = 1'b0;
    leave      = '0;
    disc       = '0;
    inj        = '0;
    snd        = '0;
    sgen       = 1'b0;
    nack_wait  = -1;
    nack_seq   = '0;
    nack_gen   = 1'b0;
    arm_q      = 1'b0;
    foreach (kinds_seen[k]) kinds_seen[k] = 0;
    repeat (3) @(posedge clk);
    #(ClkPeriod / 4) rst_n = 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      if (rst_n && !$isunknown(evt.kind)) kinds_seen[int'(evt.kind)]++;
      // NACK from the backward word of the cycle that ended
      // (a backward word loaded with an injected flip is not trusted)
      if (rst_n && !arm_q && bwd_lnk[12] && bwd_lnk[13] != sgen && nack_wait < 0) begin
        nack_wait = $urandom_range(3);
        nack_seq  = bwd_lnk[11:9];
        nack_gen  = bwd_lnk[13];
      end
      arm_q = inj.bwd_arm;
      #(ClkPeriod / 4);
      if ($urandom_range(2999) == 0) begin
        rst_n     = 1'b0;
        snd       = '0;
        sgen      = 1'b0;
        nack_wait = -1;
      end else begin
        rst_n = 1'b1;
      end
      if (nack_wait == 0) begin
        snd  = nack_seq;
        sgen = nack_gen;
      end
      if (nack_wait >= 0) nack_wait--;
      valid = ($urandom_range(99) < 60) ? (NumVc'(1) << $urandom_range(NumVc - 1)) : '0;
      ctrl = fwd_word(
          valid,
          snd,
          sgen,
          (valid != '0 && $urandom_range(
              99
          ) < 4) ? 2'($urandom_range(
              3, 1)) : 2'b00
      );
      if ($urandom_range(99) < 3) begin
        for (int unsigned b = 0; b < $urandom_range(3, 1); b++) begin
          ctrl[$urandom_range(CtrlW-1)] ^= 1'b1;
        end
      end
      {fwd.lnk, fwd.valid} = ctrl;
      fwd.flit             = '0;
      if ($urandom_range(99) < 3) begin
        fwd.flit[$urandom_range(PlCwW-1)] ^= 1'b1;
        fwd.flit[$urandom_range(PlCwW-1)] ^= 1'b1;
      end
      hdr_bad    = ($urandom_range(99) < 2);
      hdr_poison = ($urandom_range(99) < 10);
      if (valid != '0) snd = snd + 1'b1;
      leave        = NumVc'($urandom());
      disc         = NumVc'($urandom()) & NumVc'($urandom());
      inj.bwd_arm  = ($urandom_range(99) < 2);
      inj.bwd_mask = ori_pkg::LinkInjMaskW'(1) << $urandom_range(BwdW - 1);
    end
    $display(
        "accepted %0d (marked or poisoned cases %0d), NACKs %0d, %s %0d seq %0d hdr %0d pl %0d",
        accepted, marked, nacks, "events ctrl", kinds_seen[1], kinds_seen[2], kinds_seen[3],
        kinds_seen[4]);
    if (accepted < 1000 || nacks < 100 || marked < 5 || kinds_seen[1] == 0 || kinds_seen[2] == 0 ||
        kinds_seen[3] == 0 || kinds_seen[4] == 0) begin
      $error("the stimulus did not reach accepts, NACKs and every receiver event kind");
      errors++;
    end
    ori_tb_finish(errors);
  end

endmodule
