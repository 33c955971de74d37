// ori_top_err_rec: one error record as the interrupt service returns it for a node whose
// ERR_STATUS flags an error or a timeout (reliability specification, "Error log node"): the
// status, the first-error capture (kind, log port, VC, syndrome, SrcID, DestID, NI event
// bits) and when the service read it. With the link layer, also the node's link-layer log
// when ERR_STATUS.link was set (has_link): LINK_STATUS, LINK_FAILED and the first link error
// (kind, log port, expected and received sequence numbers).
class ori_top_err_rec;

  int unsigned router;
  bit [31:0] status;  // ERR_STATUS: [0] captured, [1] overflow, [2] counter overflow, [3] timeout
  int unsigned kind;  // ori_pkg::err_type_e, 7 for an NI event
  int unsigned port;  // log port: 0 .. 4 router input, 5 NI
  int unsigned vc;
  int unsigned syndrome;
  int unsigned src;
  int unsigned dst;
  bit [9:0] ni;  // ni_evt_t bits of an NI capture (ERR_CAP_NI[9:0], AXI5 events included)
  int unsigned cycle;  // NoC cycle of the service
  bit has_link;  // the link-layer log was read into the fields below
  bit [3:0] link_status;  // LINK_STATUS: [0] captured, [1] overflow, [2] counter ovf, [3] failed
  bit [5:0] link_failed;  // LINK_FAILED: bit p, the sender of log port p reports failure
  int unsigned link_kind;  // ori_pkg::link_err_e of the capture (0 when none)
  int unsigned link_port;
  int unsigned link_exp_seq;
  int unsigned link_rcv_seq;

  function string sprint();
    if (has_link) begin
      return $sformatf(
          "%s link status 0x%0h failed 0x%02h kind %0d port %0d exp %0d rcv %0d",
          sprint_err(),
          link_status,
          link_failed,
          link_kind,
          link_port,
          link_exp_seq,
          link_rcv_seq
      );
    end
    return sprint_err();
  endfunction

  function string sprint_err();
    return $sformatf(
        "router %0d status 0x%0h kind %0d port %0d vc %0d syndrome 0x%02h src %0d dst %0d %s0x%03h",
        router,
        status,
        kind,
        port,
        vc,
        syndrome,
        src,
        dst,
        "ni ",
        ni
    );
  endfunction

endclass
