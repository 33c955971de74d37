// ori_lr_sb: scoreboard of the link-pair bench, independent of the reference model: every
// granted flit is expected once, in grant order within its VC, as it was offered to the sender
// (with any damage given to it before the sender); every flit the receiver accepts (acc_o) is
// decoded by the bench's SECDED decoder and compared with the oldest expected flit of the VC
// of its valid bit (link document, "Receiver" and "Errors that enter the link"):
//   - a correctable codeword (single-bit errors are corrected downstream) must equal the
//     expected one after correction;
//   - an uncorrectable header is allowed only when the expected flit's header was already
//     uncorrectable as offered (case 4b) and must then equal it bit for bit; its payload is
//     not examined;
//   - an uncorrectable payload behind a good header is allowed when the expected payload was
//     already uncorrectable as offered (case 4e: equal bit for bit) or when the header carries
//     poison and the expected payload was correctable (case 4d, a link error on a poisoned
//     flit: the payload is not compared).
// A mismatch is a lost, duplicated, reordered or corrupted flit, or a flit damaged on the link
// that was accepted. acc_hdr_pre, acc_pl_pre and acc_pl_poison count cases 4b, 4e and 4d.
class ori_lr_sb;
  ori_tb_flit_pkg::tb_cfg_t   c;
  ori_tb_flit_pkg::flit_vec_t expq          [NumVc] [$];
  longint unsigned            accepted      [NumVc];
  longint unsigned            corrected;
  longint unsigned            acc_hdr_pre;
  longint unsigned            acc_pl_pre;
  longint unsigned            acc_pl_poison;
  int                         errors;

  function new(ori_tb_flit_pkg::tb_cfg_t cfg);
    this.c      = cfg;
    this.errors = 0;
    clear();
  endfunction

  function void clear();
    for (int v = 0; v < NumVc; v++) begin
      expq[v].delete();
      accepted[v] = 0;
    end
    corrected     = 0;
    acc_hdr_pre   = 0;
    acc_pl_pre    = 0;
    acc_pl_poison = 0;
  endfunction

  function int unsigned pending();
    int unsigned n;
    n = 0;
    for (int v = 0; v < NumVc; v++) n += expq[v].size();
    return n;
  endfunction

  function void expect_flit(int unsigned v, ori_tb_flit_pkg::flit_vec_t f);
    expq[v].push_back(f);
  endfunction

  function void fail(string msg);
    $error("scoreboard: %s", msg);
    errors++;
  endfunction

  function void on_accept(int unsigned v, ori_tb_flit_pkg::flit_vec_t wire_flit,
                          longint unsigned cyc);
    ori_tb_flit_pkg::secded_res_t hr;
    ori_tb_flit_pkg::secded_res_t pr;
    ori_tb_flit_pkg::secded_res_t eh;
    ori_tb_flit_pkg::secded_res_t ep;
    ori_tb_flit_pkg::flit_vec_t   e;
    bit                           ok;
    string                        why;
    if (expq[v].size() == 0) begin
      fail($sformatf("cycle %0d VC %0d: flit accepted with none expected (duplicate)", cyc, v));
      return;
    end
    e   = expq[v][0];
    hr  = ori_tb_flit_pkg::flit_hdr_decode(c, wire_flit);
    pr  = ori_tb_flit_pkg::flit_pl_decode(c, wire_flit);
    eh  = ori_tb_flit_pkg::flit_hdr_decode(c, e);
    ep  = ori_tb_flit_pkg::flit_pl_decode(c, e);
    ok  = 1'b1;
    why = "";
    if (hr.uncorr) begin
      // Case 4b: the header was uncorrectable as offered; the payload is not examined.
      if (!eh.uncorr) begin
        ok  = 1'b0;
        why = "uncorrectable header that was correctable as offered (a link error accepted)";
      end else if (ori_tb_flit_pkg::flit_hdr_cw(
              c, wire_flit
          ) != ori_tb_flit_pkg::flit_hdr_cw(
              c, e
          )) begin
        ok  = 1'b0;
        why = "uncorrectable header differs from the one offered";
      end
      acc_hdr_pre++;
    end else begin
      if (eh.uncorr || hr.cw != eh.cw) begin
        ok  = 1'b0;
        why = "header differs from the one offered (after correction)";
      end else if (pr.uncorr) begin
        if (ep.uncorr) begin
          // Case 4e: the payload was uncorrectable as offered.
          if (ori_tb_flit_pkg::flit_pl_cw(c, wire_flit) != ori_tb_flit_pkg::flit_pl_cw(c, e)) begin
            ok  = 1'b0;
            why = "uncorrectable payload differs from the one offered";
          end
          acc_pl_pre++;
        end else if (ori_tb_flit_pkg::hdr_unpack(c, hr.cw).poison) begin
          // Case 4d: a payload damaged on the link of a poisoned flit.
          acc_pl_poison++;
        end else begin
          ok  = 1'b0;
          why = "uncorrectable payload of a flit not poisoned, correctable as offered";
        end
      end else if (ep.uncorr || pr.cw != ep.cw) begin
        ok  = 1'b0;
        why = "payload differs from the one offered (after correction)";
      end
      if (hr.single || pr.single) corrected++;
    end
    if (!ok) begin
      fail($sformatf(
           "cycle %0d VC %0d: accepted %h, expected %h: %s %s",
           cyc,
           v,
           wire_flit,
           e,
           why,
           "(lost, duplicated, reordered or corrupted)"
           ));
    end
    void'(expq[v].pop_front());
    accepted[v]++;
  endfunction

endclass
