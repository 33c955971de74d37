// ori_top_inj: one error injection of the environment and its prediction: the link (router
// output port 0 .. 4, or 5 for the NI injection port of the router's endpoint), the VC, the
// header or payload mask (one or two bits), where the flit is checked (the receiving router's
// input port, or log port 5 of the NI flit port that ejects it), the syndrome the check must
// compute (the bench's SECDED code, ori_tb_flit_pkg, from the flit document), and the
// (source, destination) router pairs whose packets of that VC cross the link (the model's
// routes). An uncorrectable injection must show as exactly one affected transaction, unless
// the fabric has the link layer with retry and the injection is at the output link register
// (site 0): then it must end in a replay and affect none. At the site before the replay buffer
// (pre, INJ_CTRL[4]; reliability document) the flit enters the link damaged: the sender marks
// it and the receiving port takes the error path as without the link layer (link document,
// "Errors that enter the link"), with no link event, retry or replay.
// With the link layer an injection may also be a control-wire injection of the link-layer
// log (link_kind): the forward control codeword of the next flit word sent at (router,
// port), or the next backward word that input port port of router sends; each has the
// link's sender (tx_router, tx_port: the log port whose sender counts retries and
// backward-word errors) and receiver (rx_router, rx_port), and the link-layer event the
// model predicts (link_evt, ori_pkg::link_err_e) at the node that reports it.
class ori_top_inj;

  // link_kind
  localparam int LinkNone = 0;  // flit injection (INJ_*)
  localparam int LinkFwd = 1;  // LINK_INJ_FWD at output port `port` of `router`
  localparam int LinkBwd = 2;  // LINK_INJ_BWD at input port `port` of `router`

  int unsigned id;
  int unsigned router;
  int unsigned port;
  int unsigned vc;
  bit hdr;  // header codeword (1) or payload codeword (0)
  bit dbl;  // two bits: uncorrectable
  bit [31:0] hdr_mask;
  bit [127:0] pl_mask;
  int unsigned rx_router;
  int unsigned rx_port;
  int unsigned syndrome;
  bit [15:0] pairs[$];  // {src, dst}
  int unsigned t_arm;
  int unsigned t_fire;
  bit fired;
  bit disarmed;  // disarmed without having fired: it never will
  int unsigned claims;  // transactions attributed to it (0 or 1: the matching)
  int match = -1;  // the transaction attributed to it (ori_top_err_sb)
  time t_made;  // simulation time of the prediction, before the arming
  bit captured;
  // Link layer
  bit retry;  // the fabric has the link layer: no poison, a replay instead (site 0)
  bit pre;  // injected before the replay buffer (site 1): the error path, no replay
  int unsigned link_kind;
  bit [31:0] link_mask;
  int unsigned tx_router;
  int unsigned tx_port;
  int unsigned link_evt;  // link_err_e predicted (0: none)
  bit link_captured;  // a link-log record of its node was read after it fired

  // Error class at the receiving port: 0 header corrected, 1 header uncorrectable, 2 payload
  // corrected, 3 payload uncorrectable (ERR_CNT kind, err_type_e - 1).
  function int unsigned cls();
    return (hdr ? 0 : 2) + (dbl ? 1 : 0);
  endfunction

  // The injection poisons or discards a packet (no link layer to replay it, or the flit
  // entered the link damaged).
  function bit poisons();
    return dbl && link_kind == LinkNone && (!retry || pre);
  endfunction

  // The injection starts one replay at its sender.
  function bit replays();
    return link_kind == LinkFwd || (link_kind == LinkNone && dbl && retry && !pre);
  endfunction

  function bit has_pair(int unsigned src, int unsigned dst);
    foreach (pairs[i]) if (pairs[i] == {src[7:0], dst[7:0]}) return 1'b1;
    return 1'b0;
  endfunction

  function string sprint();
    if (link_kind != LinkNone) begin
      return $sformatf(
          "inj %0d router %0d port %0d %s mask 0x%0h (sender %0d/%0d, receiver %0d/%0d, event %0d)",
          id,
          router,
          port,
          link_kind == LinkFwd ? "forward control word" : "backward word",
          link_mask,
          tx_router,
          tx_port,
          rx_router,
          rx_port,
          link_evt
      );
    end
    return $sformatf(
        "inj %0d router %0d port %0d vc %0d %s %s%s (rx router %0d port %0d, syndrome 0x%02h)",
        id,
        router,
        port,
        vc,
        hdr ? "header" : "payload",
        dbl ? "double" : "single",
        pre ? " before the replay buffer" : "",
        rx_router,
        rx_port,
        syndrome
    );
  endfunction

endclass
