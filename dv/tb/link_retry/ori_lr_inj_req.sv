// ori_lr_inj_req: one injection request of a link-pair test.
//   where  LrWireCtrl, LrWireHdr, LrWirePl, LrWireBwd: a flip of the word on the wire (bench
//          wire model); LrFlipHdr, LrFlipPl: the sender's flit_flip_i; LrInjFwd, LrInjBwd:
//          link_inj_i of the sender (fwd) or the receiver (bwd); LrPreHdr, LrPrePl: damage of
//          the next granted flit before the sender (offered with it, held in the replay
//          buffer). mask: the bits of the codeword (header, payload, forward control or
//          backward codeword numbering).
//   when   for wire flips: the word it hits (LrAny, LrFlitNew a flit sent the first time,
//          LrFlitReplay a flit sent again, LrFlit any flit, LrIdle an idle word, LrAck a
//          backward word with nack 0, LrNack one with nack 1, LrReplayExp a replayed flit
//          that is current and carries the receiver's expected number, LrFlitPre the first
//          sending of a flit offered with damage); design injections are armed until they
//          fire.
//   skip   matching words let through first; count  matching words hit in a row (wire) or
//          fires (design); fired  cycles of the hits.
class ori_lr_inj_req;
  int                       where;
  int                       when;
  int                       skip;
  int                       count;
  ori_tb_flit_pkg::cw_vec_t mask;
  longint unsigned          fired [$];

  function new(int inj_where, int inj_when, ori_tb_flit_pkg::cw_vec_t inj_mask, int inj_count = 1,
               int inj_skip = 0);
    this.where = inj_where;
    this.when  = inj_when;
    this.mask  = inj_mask;
    this.count = inj_count;
    this.skip  = inj_skip;
  endfunction

  function bit done();
    return count <= 0;
  endfunction

  function bit is_bwd();
    return where == LrWireBwd || where == LrInjBwd;
  endfunction

endclass
