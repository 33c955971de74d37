// ori_top_err_rec: one error record as the interrupt service returns it for a node whose
// ERR_STATUS flags an error or a timeout (reliability specification, "Error log node"): the
// status, the first-error capture (kind, log port, VC, syndrome, SrcID, DestID, NI event
// bits), the link-layer log's status where ERR_STATUS.link was set, and when the service read
// it.
class ori_top_err_rec;

  int unsigned router;
  bit [31:0] status;  // ERR_STATUS: [0] captured, [1] overflow, [2] counter overflow, [3] timeout
  int unsigned kind;  // ori_pkg::err_type_e, 7 for an NI event
  int unsigned port;  // log port: 0 .. 4 router input, 5 NI
  int unsigned vc;
  int unsigned syndrome;
  int unsigned src;
  int unsigned dst;
  bit [7:0] ni;  // ni_evt_t bits of an NI capture
  bit has_link;  // ERR_STATUS[4] was set: the service read the link-layer log
  bit [31:0] link_status;  // LINK_STATUS as read (reliability specification, "Link-layer log")
  int unsigned cycle;  // NoC cycle of the service

  function string sprint();
    return $sformatf(
        "router %0d status 0x%0h kind %0d port %0d vc %0d syndrome 0x%02h src %0d dst %0d %s0x%02h%s",
        router,
        status,
        kind,
        port,
        vc,
        syndrome,
        src,
        dst,
        "ni ",
        ni,
        has_link ? $sformatf(" link status 0x%0h", link_status) : ""
    );
  endfunction

endclass
