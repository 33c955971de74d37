// ori_mi_rec: the scoreboard's record of one transaction accepted at the MI's AXI port: the
// manager agent's item, the outcome the model expects (destination node, or a local SLVERR or
// DECERR), whether its WLAST was misplaced on purpose, and what the SI-side emulator saw and
// answered (tag, slot and epoch of its request and W packets, request and W packet seen,
// response sent, R packets not sent, per-beat data check mask), whether the MI must answer it
// by its timeout, and whether the model declared it lost (a younger response of its tag came
// first).
class ori_mi_rec;

  ori_axi_item it;
  int exp_code;  // destination node >= 0, ExpectSlverr or ExpectDecerr
  bit wlast_bad;  // WLAST not on beat len + 1
  int tag;  // tag of its request packet, -1 before it is seen
  int w_tag;  // tag of its W packet, -1 before it is seen
  bit req_seen;
  bit w_seen;
  bit rsp_built;
  bit rsp_sent;
  int unsigned t_due;  // cycle from which the emulator may answer
  int unsigned t_req;  // cycle its request packet reached the emulator
  int slot;  // slot and epoch of its request packet, -1 before it is seen
  int epoch;
  int w_slot;  // slot and epoch of its W packet, -1 before it is seen
  int w_epoch;
  int unsigned r_pkts_lost;  // R packets the emulator did not send
  bit model_lost;  // declared lost by the model: SLVERR beyond the delivered beats
  bit ambiguous;  // its outcome may be the response or the timeout (epoch may advance)
  bit rsp_dropped;  // the model says the MI drops its response (stale or late)
  bit lost;  // planned: the emulator never answers
  bit by_timeout;  // the MI must answer it by its timeout (SLVERR)
  bit released;  // its tag and in-flight count have been released in the scoreboard
  bit timed_out;  // completed at the AXI port with the timeout's SLVERR
  bit data_chk[$];  // per R beat: compare data (not poisoned, not truncated)
  bit exp_rpoison[$];  // per R beat: RPOISON expected (an AXI5 MI's poisoned beat)
  // R packets built by the emulator, in order: beats per packet and, flat, each beat's
  // expected response, data and data check; taken into the item's expectations as each head
  // reaches the MI (with the model's padding).
  int unsigned seg_beats[$];
  bit [1:0] seg_resp[$];
  bit [MaxDataW-1:0] seg_data[$];
  bit seg_chk[$];
  bit seg_rpoison[$];

  function new(ori_axi_item it);
    this.it     = it;
    tag         = -1;
    w_tag       = -1;
    req_seen    = 1'b0;
    w_seen      = 1'b0;
    rsp_built   = 1'b0;
    rsp_sent    = 1'b0;
    slot        = -1;
    epoch       = -1;
    w_slot      = -1;
    w_epoch     = -1;
    r_pkts_lost = 0;
    model_lost  = 1'b0;
    ambiguous   = 1'b0;
    rsp_dropped = 1'b0;
    lost        = 1'b0;
    by_timeout  = 1'b0;
    released    = 1'b0;
    timed_out   = 1'b0;
    wlast_bad   = it.is_write && (it.w_beats != it.beats());
  endfunction

  function bit network();
    return exp_code >= 0;
  endfunction

  // (direction, AXI ID) as one key
  function int key();
    return (it.is_write ? 0 : 65536) + int'(it.id);
  endfunction

endclass
