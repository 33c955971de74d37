// ori_ni_pkt_gen: builds the flits of ejection-link packets for an NI bench as link agent
// items (ori_link_item: flit encoded with ori_tb_flit_pkg, errors as its flip_mask, applied by
// the driver after encoding; tag = the ori_ni_err_kind_e of the flit).
//
// API
//   new(cfg, node_id)   cfg: ori_tb_flit_pkg::tb_cfg(idx); node_id: the port's node
//   packet(vc, len, dst, poison, no_head, errs)
//                       the items of one packet on VC vc: len flits, header {head, tail,
//                       poison, vc, dst, src random}, random payloads; errs[i] is the error of
//                       flit i (ErrKindNone when errs is shorter); no_head leaves out flit 0
//                       (ErrKindNoHead on the rest); ErrKindWrongDst in errs[0] replaces dst
//                       by another node
//   random_packet(vc, max_len, err_pct, pkt_err_pct)
//                       len 1 .. max_len; each flit has an error with err_pct percent
//                       chance (one of Hdr1, Hdr2, Pl1, Pl2, VcMis); the packet is poisoned,
//                       sent to another node or sent without its head, each with pkt_err_pct
//                       percent chance (only with err_pct > 0)
class ori_ni_pkt_gen;

  ori_tb_flit_pkg::tb_cfg_t c;
  int unsigned              node_id;
  int unsigned              pkt_count;

  function new(ori_tb_flit_pkg::tb_cfg_t c, int unsigned node_id);
    this.c         = c;
    this.node_id   = node_id;
    this.pkt_count = 0;
  endfunction

  function ori_tb_flit_pkg::cw_vec_t rand_payload();
    ori_tb_flit_pkg::cw_vec_t p;
    for (int unsigned b = 0; b < ori_tb_flit_pkg::MaxCwW; b += 32) p[b+:32] = $urandom();
    return p & ((ori_tb_flit_pkg::cw_vec_t'(1) << c.data_w) - 1);
  endfunction

  // Two distinct bit positions below n.
  protected function void two_bits(int unsigned n, output int unsigned a, output int unsigned b);
    a = $urandom_range(n - 1);
    b = $urandom_range(n - 2);
    if (b >= a) b++;
  endfunction

  // Applies err to the encoded flit f: bit flips go to mask (the wire), a VC mismatch
  // re-encodes the header of f with another vc.
  function void apply_err(inout ori_tb_flit_pkg::flit_vec_t f,
                          output ori_tb_flit_pkg::flit_vec_t mask, input ori_ni_err_kind_e err,
                          input int unsigned vc);
    int unsigned              a;
    int unsigned              b;
    ori_tb_flit_pkg::tb_hdr_t h;
    mask = '0;
    unique case (err)
      ErrKindHdr1: mask = ori_tb_flit_pkg::hdr_flip(c, $urandom_range(c.hdr_cw_w - 1));
      ErrKindHdr2: begin
        two_bits(c.hdr_cw_w, a, b);
        mask = ori_tb_flit_pkg::hdr_flip(c, a) ^ ori_tb_flit_pkg::hdr_flip(c, b);
      end
      ErrKindPl1:  mask = ori_tb_flit_pkg::pl_flip(c, $urandom_range(c.pl_cw_w - 1));
      ErrKindPl2: begin
        two_bits(c.pl_cw_w, a, b);
        mask = ori_tb_flit_pkg::pl_flip(c, a) ^ ori_tb_flit_pkg::pl_flip(c, b);
      end
      ErrKindVcMis: begin
        h    = ori_tb_flit_pkg::flit_hdr(c, f);
        h.vc = 2'((vc + 1 + $urandom_range(1)) % ori_tb_flit_pkg::NumVc);
        f    = ori_tb_flit_pkg::replace_hdr(c, f, h);
      end
      default:     ;
    endcase
  endfunction

  function void packet(int unsigned vc, int unsigned len, int unsigned dst, bit poison, bit no_head,
                       ori_ni_err_kind_e errs[$], ref ori_link_agent_pkg::ori_link_item items[$]);
    ori_tb_flit_pkg::tb_hdr_t         h;
    ori_tb_flit_pkg::flit_vec_t       f;
    ori_tb_flit_pkg::flit_vec_t       mask;
    ori_link_agent_pkg::ori_link_item it;
    ori_ni_err_kind_e                 err;
    int unsigned                      src;
    src = $urandom_range(c.num_routers - 1);
    if (errs.size() > 0 && errs[0] == ErrKindWrongDst) begin
      dst = (node_id + 1 + $urandom_range(c.num_routers - 2)) % c.num_routers;
    end
    pkt_count++;
    for (int unsigned i = 0; i < len; i++) begin
      if (no_head && i == 0) continue;
      h   = ori_tb_flit_pkg::make_hdr(i == 0, i + 1 == len, poison, vc, dst, src);
      f   = ori_tb_flit_pkg::make_flit(c, h, rand_payload());
      err = (i < errs.size()) ? errs[i] : ErrKindNone;
      if (no_head) err = ErrKindNoHead;
      apply_err(f, mask, err, vc);
      it           = new(vc, f, int'(err));
      it.flip_mask = mask;
      items.push_back(it);
    end
  endfunction

  function void random_packet(int unsigned vc, int unsigned max_len, int unsigned err_pct,
                              int unsigned pkt_err_pct,
                              ref ori_link_agent_pkg::ori_link_item items[$]);
    ori_ni_err_kind_e errs    [$];
    int unsigned      len;
    bit               poison;
    bit               no_head;
    int unsigned      sel;
    len     = $urandom_range(max_len, 1);
    poison  = 1'b0;
    no_head = 1'b0;
    if (err_pct > 0 && $urandom_range(99) < pkt_err_pct) begin
      sel = $urandom_range(2);
      if (sel == 0) poison = 1'b1;
      else if (sel == 1) errs.push_back(ErrKindWrongDst);
      else no_head = (len > 1);
    end
    for (int unsigned i = 0; i < len; i++) begin
      if (i == 0 && errs.size() > 0) continue;  // no other error on a wrong-dst head
      if (err_pct > 0 && $urandom_range(99) < err_pct) begin
        errs.push_back(ori_ni_err_kind_e'(ErrKindHdr1 + $urandom_range(4)));
      end else begin
        errs.push_back(ErrKindNone);
      end
    end
    packet(vc, len, node_id, poison, no_head, errs, items);
  endfunction

endclass
