// ori_lr_injector: error injection of the link-pair bench. Tests queue requests
// (ori_lr_inj_req); one forward and one backward request are served at a time, in order.
// Per cycle choose() gets what the link carries in the cycle (the reference model's link
// register and backward register, before any flip) and sets the wire flips and the design's
// injection inputs of the cycle; after the model's end-of-cycle step, fired() counts the
// design injections that fired. Random mode (fwd_pct, bwd_pct): in a cycle without a request,
// a random flip of the forward words (one to three control bits, or one or two header or
// payload bits, the latter not on a flit that already carries a flip of flit_flip_i or damage
// from before the sender) or of the backward word (one to three bits), within the code's
// detection guarantee (distance 4). Damage before the sender (LrPreHdr, LrPrePl, or at random
// pre_pct percent of the granted flits: one or two bits of the header or the payload
// codeword) is taken by take_pre() for each granted flit.
class ori_lr_injector;
  ori_tb_flit_pkg::tb_cfg_t c;
  int unsigned fwd_w;
  int unsigned bwd_w;
  int unsigned nack_bit;
  int unsigned fwd_pct;
  int unsigned bwd_pct;
  int unsigned pre_pct;
  int unsigned pre_dbl_pct;
  longint unsigned pre_hits;
  ori_lr_inj_req fwd_q[$];
  ori_lr_inj_req bwd_q[$];
  // Outputs of the cycle
  logic [31:0] ctrl_mask;
  logic [31:0] hdr_mask;
  ori_tb_flit_pkg::cw_vec_t pl_mask;
  logic [31:0] bwd_mask;
  logic [31:0] flip_hdr;
  ori_tb_flit_pkg::cw_vec_t flip_pl;
  bit fwd_arm;
  logic [31:0] fwd_inj_mask;
  bit bwd_arm;
  logic [31:0] bwd_inj_mask;
  longint unsigned wire_fwd_hits;
  longint unsigned wire_bwd_hits;
  bit exp_current;  // the cycle's flit is current and the expected one
  bit flit_flipped;  // the cycle's flit already carries a flit_flip_i flip or earlier damage
  bit flit_pre;  // the cycle's flit was offered with damage

  function new(ori_tb_flit_pkg::tb_cfg_t cfg, int unsigned fwd_bits, int unsigned bwd_bits,
               int unsigned nack_pos);
    this.c           = cfg;
    this.fwd_w       = fwd_bits;
    this.bwd_w       = bwd_bits;
    this.nack_bit    = nack_pos;
    this.fwd_pct     = 0;
    this.bwd_pct     = 0;
    this.pre_pct     = 0;
    this.pre_dbl_pct = 50;
    clear();
  endfunction

  function void clear();
    fwd_q.delete();
    bwd_q.delete();
    wire_fwd_hits = 0;
    wire_bwd_hits = 0;
    pre_hits      = 0;
    clear_cycle();
  endfunction

  function void clear_cycle();
    ctrl_mask    = '0;
    hdr_mask     = '0;
    pl_mask      = '0;
    bwd_mask     = '0;
    flip_hdr     = '0;
    flip_pl      = '0;
    fwd_arm      = 1'b0;
    fwd_inj_mask = '0;
    bwd_arm      = 1'b0;
    bwd_inj_mask = '0;
  endfunction

  function void add(ori_lr_inj_req r);
    if (r.is_bwd()) bwd_q.push_back(r);
    else fwd_q.push_back(r);
  endfunction

  function bit idle();
    return fwd_q.size() == 0 && bwd_q.size() == 0;
  endfunction

  function bit word_matches(int when, int fwd_id, bit replayed, logic [31:0] bwd);
    case (when)
      LrReplayExp:  return fwd_id >= 0 && replayed && exp_current;
      LrAny:        return 1'b1;
      LrFlitNew:    return fwd_id >= 0 && !replayed;
      LrFlitReplay: return fwd_id >= 0 && replayed;
      LrFlit:       return fwd_id >= 0;
      LrFlitPre:    return fwd_id >= 0 && !replayed && flit_pre;
      LrIdle:       return fwd_id < 0;
      LrAck:        return !bwd[nack_bit];
      LrNack:       return bwd[nack_bit];
      default:      return 1'b0;
    endcase
  endfunction

  function logic [31:0] rand_bits(int unsigned width, int unsigned nbits);
    logic [31:0] m;
    m = '0;
    while ($countones(m) < int'(nbits)) m[$urandom_range(width-1)] = 1'b1;
    return m;
  endfunction

  function ori_tb_flit_pkg::cw_vec_t rand_cw_bits(int unsigned width, int unsigned nbits);
    ori_tb_flit_pkg::cw_vec_t m;
    m = '0;
    while ($countones(m) < int'(nbits)) m[$urandom_range(width-1)] = 1'b1;
    return m;
  endfunction

  // Forward: wire flips and design injections of the cycle.
  function void choose_fwd(int fwd_id, bit replayed, logic [31:0] bwd, longint unsigned cyc);
    ori_lr_inj_req r;
    int unsigned   field;
    if (fwd_q.size() != 0) begin
      r = fwd_q[0];
      case (r.where)
        LrWireCtrl, LrWireHdr, LrWirePl: begin
          if (word_matches(r.when, fwd_id, replayed, bwd)) begin
            if (r.skip > 0) begin
              r.skip--;
            end else begin
              if (r.where == LrWireCtrl) ctrl_mask = 32'(r.mask);
              else if (r.where == LrWireHdr) hdr_mask = 32'(r.mask);
              else pl_mask = r.mask;
              r.fired.push_back(cyc);
              r.count--;
              wire_fwd_hits++;
              if (r.done()) void'(fwd_q.pop_front());
            end
          end
        end
        LrFlipHdr: flip_hdr = 32'(r.mask);
        LrFlipPl:  flip_pl = r.mask;
        LrInjFwd: begin
          fwd_arm      = 1'b1;
          fwd_inj_mask = 32'(r.mask);
        end
        default:   ;
      endcase
    end else if (fwd_pct != 0 && $urandom_range(99) < fwd_pct) begin
      // A flit that carries a flip of flit_flip_i gets no second flip of its codewords: the
      // sum could exceed what the code detects.
      field = flit_flipped ? 0 : $urandom_range(2);
      case (field)
        0:       ctrl_mask = rand_bits(fwd_w, $urandom_range(3, 1));
        1:       hdr_mask = rand_bits(c.hdr_cw_w, $urandom_range(2, 1));
        default: pl_mask = rand_cw_bits(c.pl_cw_w, $urandom_range(2, 1));
      endcase
      wire_fwd_hits++;
    end
  endfunction

  function void choose_bwd(int fwd_id, bit replayed, logic [31:0] bwd, longint unsigned cyc);
    ori_lr_inj_req r;
    if (bwd_q.size() != 0) begin
      r = bwd_q[0];
      if (r.where == LrWireBwd) begin
        if (word_matches(r.when, fwd_id, replayed, bwd)) begin
          if (r.skip > 0) begin
            r.skip--;
          end else begin
            bwd_mask = 32'(r.mask);
            r.fired.push_back(cyc);
            r.count--;
            wire_bwd_hits++;
            if (r.done()) void'(bwd_q.pop_front());
          end
        end
      end else begin
        bwd_arm      = 1'b1;
        bwd_inj_mask = 32'(r.mask);
      end
    end else if (bwd_pct != 0 && $urandom_range(99) < bwd_pct) begin
      bwd_mask = rand_bits(bwd_w, $urandom_range(3, 1));
      wire_bwd_hits++;
    end
  endfunction

  // Damage before the sender of a flit granted in cycle cyc: a queued LrPreHdr or LrPrePl
  // request, else at random with pre_pct.
  function void take_pre(output logic [31:0] hdr, output ori_tb_flit_pkg::cw_vec_t pl,
                         input longint unsigned cyc);
    ori_lr_inj_req r;
    hdr = '0;
    pl  = '0;
    if (fwd_q.size() != 0 && (fwd_q[0].where == LrPreHdr || fwd_q[0].where == LrPrePl)) begin
      r = fwd_q[0];
      if (r.where == LrPreHdr) hdr = 32'(r.mask);
      else pl = r.mask;
      r.fired.push_back(cyc);
      r.count--;
      pre_hits++;
      if (r.done()) void'(fwd_q.pop_front());
    end else if (pre_pct != 0 && $urandom_range(99) < pre_pct) begin
      if ($urandom_range(1) == 0) begin
        hdr = rand_bits(c.hdr_cw_w, ($urandom_range(99) < pre_dbl_pct) ? 2 : 1);
      end else begin
        pl = rand_cw_bits(c.pl_cw_w, ($urandom_range(99) < pre_dbl_pct) ? 2 : 1);
      end
      pre_hits++;
    end
  endfunction

  function void choose(int fwd_id, bit replayed, logic [31:0] bwd, longint unsigned cyc);
    clear_cycle();
    choose_fwd(fwd_id, replayed, bwd, cyc);
    choose_bwd(fwd_id, replayed, bwd, cyc);
  endfunction

  // After the cycle's model step: the design injections that fired (predicted by the model;
  // the bench checks the design's fire outputs against it).
  function void fired(logic [NumVc-1:0] enter_valid, bit fwd_fire, bit bwd_fire,
                      longint unsigned cyc);
    ori_lr_inj_req r;
    if (fwd_q.size() != 0) begin
      r = fwd_q[0];
      if (((r.where == LrFlipHdr || r.where == LrFlipPl) && enter_valid != '0) ||
          (r.where == LrInjFwd && fwd_fire)) begin
        r.fired.push_back(cyc);
        r.count--;
        if (r.done()) void'(fwd_q.pop_front());
      end
    end
    if (bwd_q.size() != 0) begin
      r = bwd_q[0];
      if (r.where == LrInjBwd && bwd_fire) begin
        r.fired.push_back(cyc);
        r.count--;
        if (r.done()) void'(bwd_q.pop_front());
      end
    end
  endfunction

endclass
