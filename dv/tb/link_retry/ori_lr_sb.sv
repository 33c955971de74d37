// ori_lr_sb: scoreboard of the link-pair bench, independent of the reference model: every
// granted flit is expected once, in grant order within its VC; every flit the receiver
// accepts (acc_o) is corrected by the bench's SECDED decoder (single-bit errors are corrected
// downstream, link document, "Receiver") and must equal the oldest expected flit of the VC of
// its valid bit. A mismatch is a lost, duplicated, reordered or corrupted flit.
class ori_lr_sb;
  ori_tb_flit_pkg::tb_cfg_t   c;
  ori_tb_flit_pkg::flit_vec_t expq      [NumVc] [$];
  longint unsigned            accepted  [NumVc];
  longint unsigned            corrected;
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
    corrected = 0;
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
    ori_tb_flit_pkg::flit_vec_t   f;
    hr = ori_tb_flit_pkg::flit_hdr_decode(c, wire_flit);
    pr = ori_tb_flit_pkg::flit_pl_decode(c, wire_flit);
    if (hr.uncorr || pr.uncorr) begin
      fail($sformatf("cycle %0d VC %0d: accepted flit with an uncorrectable codeword", cyc, v));
    end
    if (hr.single || pr.single) corrected++;
    f = ori_tb_flit_pkg::join_flit(c, hr.cw, pr.cw);
    if (expq[v].size() == 0) begin
      fail($sformatf("cycle %0d VC %0d: flit accepted with none expected (duplicate)", cyc, v));
      return;
    end
    if (f != expq[v][0]) begin
      fail($sformatf(
           "cycle %0d VC %0d: accepted %h, expected %h (lost, duplicated or reordered)",
           cyc,
           v,
           f,
           expq[v][0]
           ));
    end
    void'(expq[v].pop_front());
    accepted[v]++;
  endfunction

endclass
