// ori_top_link_pred: the reference model's prediction of what one link-layer injection does
// to the link-layer log (link document; the model's link pair, ori_model_link over DPI). The
// top-level bench cannot run the model pair on every link cycle by cycle, so it asks the model
// for an isolated injection of the same kind and mask on one link: a pair of the fabric's
// configuration streams flits of VC 0 at full rate into a receiver whose buffer drains every
// cycle; at cycle 20 the injection is armed as the node would arm it (forward control word of
// the next flit word, header or payload codeword of the next flit at the link register, the
// same before the replay buffer (the next flit offered carries the damage: reliability
// document, injection site 1), or the next backward word), and after the stream the link runs
// idle until it has settled. The totals of the model
// pair are the prediction for one such injection on a link with no other error nearby:
// receiver events per kind (control check, sequence, header, payload), sender backward-word
// events and failures, replays started, and flits sent again (which depend on what else the
// link carries, so the bench checks those against a range: see ori_top_err_sb), and the flits
// the receiver accepted as errors before the link (acc_pre: cases 4b and 4e of the link
// document). Every flit of the stream must be accepted once. stuck(n) runs the backward word
// bad in every cycle for n cycles (a backward-word injection with the every bit set) and gives
// the cycle of the failure event after the arming and the number of backward-word events.
class ori_top_link_pred;

  // Injection kinds
  localparam int KindFwd = 0;  // forward control codeword of the next flit word
  localparam int KindHdr = 1;  // header codeword of the next flit
  localparam int KindPl = 2;  // payload codeword of the next flit
  localparam int KindBwd = 3;  // the next backward word
  localparam int KindPreHdr = 4;  // header codeword of the next flit, before the replay buffer
  localparam int KindPrePl = 5;  // payload codeword of the next flit, before the replay buffer

  int model_cfg;
  int depth;
  int cred_w;
  int unsigned errors;
  // Results of the last run
  int rx_evt[7];  // receiver events by link_err_e kind (1..4)
  int tx_evt[7];  // sender events by kind (5, 6)
  int retries;
  int replayed;
  int accepted;
  int acc_pre;  // accepted as errors before the link (4b, 4e)
  int sent;
  int fail_cycle;  // cycle of LinkErrFail (-1: none)

  function new(int model_cfg, int depth, int cred_w);
    this.model_cfg = model_cfg;
    this.depth     = depth;
    this.cred_w    = cred_w;
    errors         = 0;
  endfunction

  function void fail(string msg);
    $error("link model prediction: %s", msg);
    errors++;
  endfunction

  // Runs the scenario; kind and mask as above (payload masks: codeword bits 31..0, 63..32,
  // 95..64 in pl[0..2]); n_flits the stream; bwd_every keeps the backward injection armed.
  function void run(int kind, bit [31:0] mask, bit [95:0] pl, int n_flits, bit bwd_every,
                    int max_cycles);
    int          h;
    int          rc;
    int          granted_id;
    int          offer_id;
    bit          armed;
    int          next_id;
    int          acc_prev;
    int          quiet;
    int unsigned c;
    h = ori_model_link_dpi_pkg::ori_model_link_new(model_cfg, depth, cred_w, 2);
    if (h < 0) begin
      fail($sformatf("no model pair for configuration %0d", model_cfg));
      return;
    end
    void'(ori_model_link_dpi_pkg::ori_model_link_reset(h));
    granted_id = -1;
    next_id    = 0;
    armed      = 1'b0;
    acc_prev   = 0;
    quiet      = 0;
    fail_cycle = -1;
    sent       = 0;
    for (int k = 0; k < 7; k++) begin
      rx_evt[k] = 0;
      tx_evt[k] = 0;
    end
    for (c = 0; c < max_cycles; c++) begin
      bit [31:0] flip_hdr;
      bit [95:0] flip_pl;
      int        consume;
      int        enter;
      if (c == 20) armed = 1'b1;
      void'(ori_model_link_dpi_pkg::ori_model_link_eval(h, 0, 0, 0, 0, 0, 0));
      if (ori_model_link_dpi_pkg::ori_model_link_out(
              h, ori_model_link_dpi_pkg::LmTxKind
          ) == 6) begin
        if (fail_cycle < 0) fail_cycle = int'(c);
      end
      // The grant of the previous cycle is offered now (lookahead 2).
      offer_id   = granted_id;
      granted_id = -1;
      consume    = 0;
      if (next_id < n_flits && (ori_model_link_dpi_pkg::ori_model_link_out(
              h, ori_model_link_dpi_pkg::LmCreditAvail
          ) & 1) != 0) begin
        consume    = 1;
        granted_id = next_id;
        next_id++;
      end
      flip_hdr = '0;
      flip_pl  = '0;
      if (armed && kind == KindHdr) flip_hdr = mask;
      if (armed && kind == KindPl) flip_pl = pl;
      // Before the replay buffer: the flit offered in this cycle carries the damage.
      if (armed && offer_id >= 0 && (kind == KindPreHdr || kind == KindPrePl)) begin
        void'(ori_model_link_dpi_pkg::ori_model_link_set_pre(
            h,
            (kind == KindPreHdr) ? int'(mask) : 0,
            (kind == KindPrePl) ? int'(pl[31:0]) : 0,
            (kind == KindPrePl) ? int'(pl[63:32]) : 0,
            (kind == KindPrePl) ? int'(pl[95:64]) : 0
        ));
      end
      rc = ori_model_link_dpi_pkg::ori_model_link_commit(
          h,
          consume,
          (offer_id >= 0) ? 1 : 0,
          offer_id,
          0,
          int'(flip_hdr),
          int'(flip_pl[31:0]),
          int'(flip_pl[63:32]),
          int'(flip_pl[95:64]),
          (armed && kind == KindFwd) ? 1 : 0,
          int'(mask),
          (armed && kind == KindBwd) ? 1 : 0,
          int'(mask),
          // The receiver's buffer drains every cycle: a credit falls due the cycle after
          // each accepted flit.
          acc_prev,
          0
      );
      if (rc < 0) begin
        fail($sformatf("model pair rule broken: %s", ori_model_link_dpi_pkg::ori_model_link_error(h)
             ));
        return;
      end
      if (offer_id >= 0) sent++;
      enter = rc & 7;
      // The flit injection flips the next flit entering the link register; the control-word
      // and backward injections clear their arm when they fire.
      if (armed && (kind == KindHdr || kind == KindPl) && enter != 0) armed = 1'b0;
      if (armed && (kind == KindPreHdr || kind == KindPrePl) && offer_id >= 0) armed = 1'b0;
      if (armed && kind == KindFwd && (rc & 8) != 0) armed = 1'b0;
      if (armed && kind == KindBwd && (rc & 16) != 0 && !bwd_every) armed = 1'b0;
      acc_prev = ori_model_link_dpi_pkg::ori_model_link_out(h, ori_model_link_dpi_pkg::LmAcc);
      if (c > 20 && !armed && next_id >= n_flits && ori_model_link_dpi_pkg::ori_model_link_stat(
              h, ori_model_link_dpi_pkg::LsOccupied
          ) == 0 && ori_model_link_dpi_pkg::ori_model_link_stat(
              h, 25
          ) == 0) begin
        quiet++;
        if (quiet > 20 && !bwd_every) break;
      end else begin
        quiet = 0;
      end
    end
    for (int k = 1; k <= 4; k++) rx_evt[k] = ori_model_link_dpi_pkg::ori_model_link_stat(h, 3 + k);
    for (int k = 5; k <= 6; k++) tx_evt[k] = ori_model_link_dpi_pkg::ori_model_link_stat(h, 10 + k);
    retries = ori_model_link_dpi_pkg::ori_model_link_stat(h, ori_model_link_dpi_pkg::LsRetries);
    replayed = ori_model_link_dpi_pkg::ori_model_link_stat(h, ori_model_link_dpi_pkg::LsReplayed);
    accepted = ori_model_link_dpi_pkg::ori_model_link_stat(h, ori_model_link_dpi_pkg::LsAccepted);
    acc_pre = ori_model_link_dpi_pkg::ori_model_link_stat(h, ori_model_link_dpi_pkg::LsAccHdrPre) +
        ori_model_link_dpi_pkg::ori_model_link_stat(h, ori_model_link_dpi_pkg::LsAccPlPre);
    if (!bwd_every && accepted != n_flits) begin
      fail($sformatf("kind %0d mask 0x%0h: %0d of %0d flits accepted", kind, mask, accepted, n_flits
           ));
    end
  endfunction

  // An isolated injection: the events of each kind it causes.
  function void isolated(int kind, bit [31:0] mask, bit [95:0] pl);
    run(kind, mask, pl, 40, 1'b0, 400);
  endfunction

  // The backward word flipped by mask in every cycle for n cycles, no traffic; fail_cycle is
  // then counted from the first cycle armed.
  function void stuck(bit [31:0] mask, int unsigned n);
    run(KindBwd, mask, '0, 0, 1'b1, int'(n) + 20);
    if (fail_cycle >= 0) fail_cycle -= 20;
  endfunction

  function string sprint();
    return $sformatf(
        "ctrl %0d seq %0d hdr %0d pl %0d bwd %0d fail %0d retries %0d replayed %0d, %0d %s",
        rx_evt[1],
        rx_evt[2],
        rx_evt[3],
        rx_evt[4],
        tx_evt[5],
        tx_evt[6],
        retries,
        replayed,
        acc_pre,
        "accepted as errors before the link"
    );
  endfunction

endclass
