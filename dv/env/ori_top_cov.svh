// ori_top_cov: functional coverage of the top-level tests (Verilator --coverage-user, plain
// crosses): routes (source MI x destination SI), occupancy of the VCs on the endpoint links
// (which VCs carry a flit in a cycle, per endpoint link and direction), burst shapes (length x
// size x type x strobe kind) and error classes (direction x OKAY, SLVERR, DECERR). Besides the
// covergroups it counts the bins hit itself, since Verilator's get_coverage() returns 0; no
// threshold is applied in this release.
class ori_top_cov;

  // Sampled values
  int unsigned mi;
  int unsigned si;
  int unsigned len;
  int unsigned size;
  int unsigned burst;
  int unsigned strb_kind;  // 0 full strobes, 1 partial strobes, 2 read
  int unsigned dir;  // 0 write, 1 read
  int unsigned resp_kind;  // 0 OKAY, 1 SLVERR, 2 DECERR
  int unsigned ep;
  int unsigned link_dir;  // 0 injection (NI to router), 1 ejection
  int unsigned vc_mask;
  // Own bin counts
  int unsigned route_hits[MaxPorts][MaxPorts];
  int unsigned err_hits[2][3];
  int unsigned shape_hits[bit [15:0]];
  int unsigned vc_hits[bit [15:0]];

  covergroup cg_route;
    cp_mi: coverpoint mi {bins mi[] = {[0 : 7]};}
    cp_si: coverpoint si {bins si[] = {[0 : 7]};}
    x_route: cross cp_mi, cp_si;
  endgroup

  covergroup cg_burst;
    cp_len: coverpoint len {
      bins beats_1 = {0};
      bins beats_2 = {1};
      bins beats_3_4 = {[2 : 3]};
      bins beats_5_8 = {[4 : 7]};
      bins beats_9_15 = {[8 : 14]};
      bins beats_16 = {15};
    }
    cp_size: coverpoint size {bins size[] = {[0 : 3]};}
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_strb: coverpoint strb_kind {bins full = {0}; bins partial = {1}; bins read = {2};}
    x_shape: cross cp_len, cp_size, cp_burst, cp_strb;
  endgroup

  covergroup cg_err;
    cp_dir: coverpoint dir {bins write = {0}; bins read = {1};}
    cp_resp: coverpoint resp_kind {bins okay = {0}; bins slverr = {1}; bins decerr = {2};}
    x_err: cross cp_dir, cp_resp;
  endgroup

  covergroup cg_vc;
    cp_ep: coverpoint ep {bins ep[] = {[0 : 15]};}
    cp_link: coverpoint link_dir {bins inj = {0}; bins ej = {1};}
    cp_mask: coverpoint vc_mask {bins mask[] = {[1 : 7]};}
    x_vc: cross cp_ep, cp_link, cp_mask;
  endgroup

  function new();
    cg_route = new();
    cg_burst = new();
    cg_err   = new();
    cg_vc    = new();
  endfunction

  // A completed transaction: route when it reached an SI, shape when it was legal.
  function void sample_txn(int unsigned mi, int si, ori_axi_item it, bit [1:0] resp, bit partial);
    this.mi   = mi;
    dir       = it.is_write ? 0 : 1;
    resp_kind = (resp == ori_pkg::AxiRespSlverr) ? 1 : (resp == ori_pkg::AxiRespDecerr) ? 2 : 0;
    cg_err.sample();
    err_hits[dir][resp_kind]++;
    if (si >= 0) begin
      this.si = si;
      cg_route.sample();
      route_hits[mi][si]++;
    end
    if (resp_kind == 1) return;
    len       = it.len;
    size      = it.size;
    burst     = it.burst;
    strb_kind = !it.is_write ? 2 : partial ? 1 : 0;
    cg_burst.sample();
    shape_hits[{len[3:0], size[2:0], burst[1:0], strb_kind[1:0]}]++;
  endfunction

  function void sample_vc(int unsigned ep, int unsigned link_dir, int unsigned vc_mask);
    this.ep       = ep;
    this.link_dir = link_dir;
    this.vc_mask  = vc_mask;
    cg_vc.sample();
    vc_hits[{ep[7:0], link_dir[0], vc_mask[2:0]}]++;
  endfunction

  function void report(int unsigned num_mi, int unsigned num_si);
    int unsigned routes;
    routes = 0;
    for (int unsigned m = 0; m < num_mi; m++) begin
      for (int unsigned s = 0; s < num_si; s++) if (route_hits[m][s] > 0) routes++;
    end
    $display("COVERAGE routes %0d of %0d, burst shapes %0d, VC occupancy bins %0d", routes,
             num_mi * num_si, shape_hits.size(), vc_hits.size());
    $display("COVERAGE responses W: OKAY %0d SLVERR %0d DECERR %0d; R: OKAY %0d SLVERR %0d %s%0d",
             err_hits[0][0], err_hits[0][1], err_hits[0][2], err_hits[1][0], err_hits[1][1],
             "DECERR ", err_hits[1][2]);
  endfunction

endclass
