// ori_ni_arrival_model: reference of the arrival check of one input port, written from the
// router specification ("Errors": header check, the per-VC arrival state machine ExpectHead /
// InPacket / Drain, the rebuilt poisoned tail) and the NI flit port specification (the dst
// check of the ejection port, payload correction or poison, the ejected flit fields).
//
// API
//   new(cfg, node_id, check_dst)  cfg: ori_tb_flit_pkg::tb_cfg(idx); check_dst: discard a good
//                                 head whose dst is not node_id (ErrRoute) with its packet
//   reset()                       every VC to ExpectHead
//   arrive(vc, flit)              one flit arriving on VC vc (the link's one-hot valid);
//                                 returns acc (accepted, with the accepted codeword, header
//                                 corrected or rebuilt and re-encoded, payload as received),
//                                 disc (discarded), clean (zero syndrome and not rebuilt),
//                                 rebuilt, and the header-side event (kind ErrNone: none)
//   eject(vc, acc_flit)           the ejection side of an accepted flit: the flit offered to the
//                                 unpacker and the payload-side event
// Header events are reported in every state when the check finds an error (a corrected or
// uncorrectable header, a VC mismatch); the arrival state machine adds ErrHdrUncorr with
// syndrome zero for a good flit without head at ExpectHead, and ErrRoute for the dst check.
class ori_ni_arrival_model;

  typedef enum int {
    StExpectHead,
    StInPacket,
    StDrain
  } state_e;

  ori_tb_flit_pkg::tb_cfg_t c;
  int unsigned              node_id;
  bit                       check_dst;
  state_e                   state     [ori_tb_flit_pkg::NumVc];
  int unsigned              src_q     [ori_tb_flit_pkg::NumVc];
  int unsigned              dst_q     [ori_tb_flit_pkg::NumVc];

  function new(ori_tb_flit_pkg::tb_cfg_t c, int unsigned node_id, bit check_dst);
    this.c         = c;
    this.node_id   = node_id;
    this.check_dst = check_dst;
    reset();
  endfunction

  function void reset();
    for (int unsigned v = 0; v < ori_tb_flit_pkg::NumVc; v++) begin
      state[v] = StExpectHead;
      src_q[v] = 0;
      dst_q[v] = 0;
    end
  endfunction

  static function ori_pkg::err_evt_t make_evt(ori_pkg::err_type_e kind, int unsigned vc,
                                              int unsigned syndrome, int unsigned src,
                                              int unsigned dst);
    ori_pkg::err_evt_t e;
    e.kind     = kind;
    e.vc       = 2'(vc);
    e.syndrome = ori_pkg::MaxSyndW'(syndrome);
    e.src      = ori_pkg::MaxNodeW'(src);
    e.dst      = ori_pkg::MaxNodeW'(dst);
    return e;
  endfunction

  static function string evt_str(ori_pkg::err_evt_t e);
    return $sformatf("{%s vc %0d syndrome %h src %0d dst %0d}", e.kind.name(), e.vc, e.syndrome,
                     e.src, e.dst);
  endfunction

  // Accepts a head (from ExpectHead or Drain): the dst check, then the packet starts.
  protected function void take_head(int unsigned vc, ori_tb_flit_pkg::tb_hdr_t h,
                                    inout ori_ni_arr_res_t r);
    if (check_dst && (int'(h.dst) != int'(node_id))) begin
      r.disc = 1'b1;
      if (r.evt.kind == ori_pkg::ErrNone) begin
        r.evt = make_evt(ori_pkg::ErrRoute, vc, 0, h.src, h.dst);
      end
      state[vc] = h.tail ? StExpectHead : StDrain;
      return;
    end
    r.acc     = 1'b1;
    src_q[vc] = h.src;
    dst_q[vc] = h.dst;
    state[vc] = h.tail ? StExpectHead : StInPacket;
  endfunction

  function ori_ni_arr_res_t arrive(int unsigned vc, ori_tb_flit_pkg::flit_vec_t f);
    ori_ni_arr_res_t              r;
    ori_tb_flit_pkg::secded_res_t d;
    ori_tb_flit_pkg::tb_hdr_t     h_rx;
    ori_tb_flit_pkg::tb_hdr_t     h;
    ori_tb_flit_pkg::tb_hdr_t     h_rb;
    bit                           bad;
    r.acc        = 1'b0;
    r.disc       = 1'b0;
    r.clean      = 1'b0;
    r.rebuilt    = 1'b0;
    r.from_drain = 1'b0;
    r.flit       = '0;
    r.evt        = make_evt(ori_pkg::ErrNone, 0, 0, 0, 0);
    d            = ori_tb_flit_pkg::flit_hdr_decode(c, f);
    h_rx         = ori_tb_flit_pkg::flit_hdr(c, f);
    h            = ori_tb_flit_pkg::hdr_unpack(c, d.cw);
    bad          = 1'b0;
    // Header check, as the flit arrives.
    if (d.uncorr) begin
      bad   = 1'b1;
      r.evt = make_evt(ori_pkg::ErrHdrUncorr, vc, d.syndrome, h_rx.src, h_rx.dst);
    end else if (int'(h.vc) != int'(vc)) begin
      bad   = 1'b1;
      r.evt = make_evt(ori_pkg::ErrVcMismatch, vc, d.syndrome, h.src, h.dst);
    end else if (d.single) begin
      r.evt = make_evt(ori_pkg::ErrHdrCorr, vc, d.syndrome, h.src, h.dst);
    end
    // Arrival state machine.
    unique case (state[vc])
      StExpectHead, StDrain: begin
        if (!bad && h.head) begin
          r.from_drain = (state[vc] == StDrain);
          take_head(vc, h, r);
        end else if (state[vc] == StExpectHead && !bad) begin
          // A good flit without head where a packet must start.
          r.disc = 1'b1;
          if (r.evt.kind == ori_pkg::ErrNone) begin
            r.evt = make_evt(ori_pkg::ErrHdrUncorr, vc, 0, h.src, h.dst);
          end
          state[vc] = h.tail ? StExpectHead : StDrain;
        end else begin
          r.disc = 1'b1;
          if (bad) state[vc] = StDrain;
          else if (h.tail) state[vc] = StExpectHead;
        end
      end
      default: begin  // StInPacket
        if (!bad) begin
          r.acc = 1'b1;
          if (h.tail) state[vc] = StExpectHead;
        end else begin
          // Truncated packet: the flit becomes the poisoned tail, header rebuilt from the
          // arrival registers; the event names the packet's src and dst.
          r.acc     = 1'b1;
          r.rebuilt = 1'b1;
          h_rb      = ori_tb_flit_pkg::make_hdr(1'b0, 1'b1, 1'b1, vc, dst_q[vc], src_q[vc]);
          r.evt.src = ori_pkg::MaxNodeW'(src_q[vc]);
          r.evt.dst = ori_pkg::MaxNodeW'(dst_q[vc]);
          r.flit    = ori_tb_flit_pkg::replace_hdr(c, f, h_rb);
          state[vc] = StDrain;
        end
      end
    endcase
    if (r.acc && !r.rebuilt) begin
      r.flit  = ori_tb_flit_pkg::join_flit(c, d.cw, ori_tb_flit_pkg::flit_pl_cw(c, f));
      r.clean = (d.syndrome == '0);
    end
    return r;
  endfunction

  // Ejection side of an accepted flit: payload correction, or poison on an uncorrectable
  // payload (event only when poison was clear); node = src.
  function ori_ni_ej_exp_t eject(int unsigned vc, ori_tb_flit_pkg::flit_vec_t acc_flit);
    ori_ni_ej_exp_t               e;
    ori_tb_flit_pkg::tb_hdr_t     h;
    ori_tb_flit_pkg::secded_res_t p;
    h         = ori_tb_flit_pkg::flit_hdr(c, acc_flit);
    p         = ori_tb_flit_pkg::flit_pl_decode(c, acc_flit);
    e.head    = h.head;
    e.tail    = h.tail;
    e.poison  = h.poison;
    e.node    = h.src;
    e.payload = p.cw & ((ori_tb_flit_pkg::cw_vec_t'(1) << c.data_w) - 1);
    e.evt     = make_evt(ori_pkg::ErrNone, 0, 0, 0, 0);
    if (p.single) begin
      e.evt = make_evt(ori_pkg::ErrPlCorr, vc, p.syndrome, h.src, h.dst);
    end else if (p.uncorr) begin
      e.poison = 1'b1;
      if (!h.poison) e.evt = make_evt(ori_pkg::ErrPlUncorr, vc, p.syndrome, h.src, h.dst);
    end
    return e;
  endfunction

endclass
