// ori_top_txn: one manager transaction as the end-to-end scoreboard tracks it: the item the
// manager agent sends, its manager and the prediction made when it was sent (destination SI
// from the model's address map, or a local DECERR or SLVERR). AXI5 (architecture, "AXI5 poison
// and data check"): the per-beat predictions of the poison and data-check model for the poison
// and check-bit errors the manager or the subordinate agent injects on it.
class ori_top_txn;

  ori_axi_item it;
  int unsigned mi;
  int dest_router;  // destination router; -1 for a local response
  int si;  // SI index of dest_router; -1 for a local response
  bit [1:0] exp_resp;
  time t_sent;
  bit forced;  // response forced by the test (a timeout it provokes)
  bit affected;  // ended in error through an injection (error scoreboard)
  bit may_timeout;  // the test accepts OKAY or a timeout (SLVERR on all beats)
  // AXI5 predictions
  bit [1:0] exp_beat_resp[$];  // a read's RRESP per beat (empty: exp_resp on every beat)
  bit exp_rpoison[$];  // a read's RPOISON per beat at the manager (empty: none)
  bit [15:0] exp_sub_wpoison;  // a write's beats that the subordinate sees with WPOISON
  bit [15:0] exp_strb_zero;  // a write's beats that the subordinate sees with WSTRB 0
  bit poisoned;  // some beat travels poisoned in the network
  bit addr_local;  // answered SLVERR by the MI for its failed address check

  function new(ori_axi_item it, int unsigned mi);
    this.it         = it;
    this.mi         = mi;
    dest_router     = -1;
    si              = -1;
    exp_resp        = ori_pkg::AxiRespOkay;
    t_sent          = $time;
    forced          = 1'b0;
    affected        = 1'b0;
    may_timeout     = 1'b0;
    exp_sub_wpoison = '0;
    exp_strb_zero   = '0;
    poisoned        = 1'b0;
    addr_local      = 1'b0;
  endfunction

  // Expected response code of beat k (of the B for a write).
  function bit [1:0] exp_at(int unsigned k);
    return (k < exp_beat_resp.size()) ? exp_beat_resp[k] : exp_resp;
  endfunction

endclass
