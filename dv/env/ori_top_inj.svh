// ori_top_inj: one error injection of the environment and its prediction: the link (router
// output port 0 .. 4, or 5 for the NI injection port of the router's endpoint), the VC, the
// header or payload mask (one or two bits), where the flit is checked (the receiving router's
// input port, or log port 5 of the NI flit port that ejects it), the syndrome the check must
// compute (the bench's SECDED code, ori_tb_flit_pkg, from the flit document), and the
// (source, destination) router pairs whose packets of that VC cross the link (the model's
// routes). An uncorrectable injection must show as exactly one affected transaction.
class ori_top_inj;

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

  // Error class at the receiving port: 0 header corrected, 1 header uncorrectable, 2 payload
  // corrected, 3 payload uncorrectable (ERR_CNT kind, err_type_e - 1).
  function int unsigned cls();
    return (hdr ? 0 : 2) + (dbl ? 1 : 0);
  endfunction

  function bit has_pair(int unsigned src, int unsigned dst);
    foreach (pairs[i]) if (pairs[i] == {src[7:0], dst[7:0]}) return 1'b1;
    return 1'b0;
  endfunction

  function string sprint();
    return $sformatf(
        "inj %0d router %0d port %0d vc %0d %s %s (rx router %0d port %0d, syndrome 0x%02h)",
        id,
        router,
        port,
        vc,
        hdr ? "header" : "payload",
        dbl ? "double" : "single",
        rx_router,
        rx_port,
        syndrome
    );
  endfunction

endclass
