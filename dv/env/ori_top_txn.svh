// ori_top_txn: one manager transaction as the end-to-end scoreboard tracks it: the item the
// manager agent sends, its manager and the prediction made when it was sent (destination SI
// from the model's address map, or a local DECERR or SLVERR).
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

  function new(ori_axi_item it, int unsigned mi);
    this.it     = it;
    this.mi     = mi;
    dest_router = -1;
    si          = -1;
    exp_resp    = ori_pkg::AxiRespOkay;
    t_sent      = $time;
    forced      = 1'b0;
    affected    = 1'b0;
    may_timeout = 1'b0;
  endfunction

endclass
