// ori_lr_source: the sender's client in the link-pair bench, as a router output or NI
// injection port is (link document, "Module ports"): per VC a queue of flits; in a cycle with
// credit_avail set for a VC that has a flit it may grant one (consume_i), taking it from its
// queue, and offers it on nxt_valid_i / nxt_flit_i lookahead - 1 cycles later. The grant
// condition used is the reference model's prediction of credit_avail_o (the bench checks the
// design's against it in every cycle).
//   push_packet(v, len)  queue a packet of len flits on VC v (random SrcID, DestID, payload)
//   auto_pct             per cycle and VC, percentage chance of queueing a random packet of
//                        1 to 4 flits while fewer than 8 flits wait (0: tests push themselves)
//   idle_pct             percentage of cycles that grant nothing although a grant is allowed
//   poison_pct           percentage of the random packets queued with the poison bit set in
//                        every header (a packet poisoned upstream)
//   grant(avail, ...)    one cycle: the grant, and the offer of the flit granted earlier
// Every granted flit gets the next id; flits[id] keeps its clean codewords and hdr[id] its
// header data bits for the model; pre_hdr[id], pre_pl[id] the damage (codeword flips) it is
// offered with (the bench's injection before the sender); offered(id) is the flit as offered.
class ori_lr_source;
  ori_tb_flit_pkg::tb_cfg_t          c;
  int unsigned                       lookahead;
  int unsigned                       auto_pct;
  int unsigned                       idle_pct;
  int unsigned                       poison_pct;
  logic                       [31:0] pre_hdr[int];
  ori_tb_flit_pkg::cw_vec_t          pre_pl[int];
  ori_tb_flit_pkg::flit_vec_t        queue        [NumVc]                                       [$];
  ori_tb_flit_pkg::flit_vec_t        flits[int];
  int                                hdr[int];
  int                                pipe_id      [    $];  // offered after the grant, -1: none
  int                                next_id;
  longint unsigned                   granted      [NumVc];

  function new(ori_tb_flit_pkg::tb_cfg_t cfg, int unsigned lookahead_cycles);
    this.c          = cfg;
    this.lookahead  = lookahead_cycles;
    this.auto_pct   = 0;
    this.idle_pct   = 0;
    this.poison_pct = 0;
    this.next_id    = 0;
    clear();
  endfunction

  function void clear();
    for (int v = 0; v < NumVc; v++) begin
      queue[v].delete();
      granted[v] = 0;
    end
    pipe_id.delete();
    for (int i = 1; i < int'(lookahead); i++) pipe_id.push_back(-1);
  endfunction

  function int unsigned queued();
    int unsigned n;
    n = 0;
    for (int v = 0; v < NumVc; v++) n += queue[v].size();
    return n;
  endfunction

  function bit pipe_empty();
    foreach (pipe_id[i]) if (pipe_id[i] >= 0) return 1'b0;
    return 1'b1;
  endfunction

  function void push_packet(int unsigned v, int unsigned len, bit poison = 1'b0);
    ori_tb_flit_pkg::tb_hdr_t h;
    int unsigned              src;
    int unsigned              dst;
    src = $urandom_range(c.num_routers - 1);
    dst = $urandom_range(c.num_routers - 1);
    for (int unsigned i = 0; i < len; i++) begin
      h = ori_tb_flit_pkg::make_hdr(i == 0, i == len - 1, poison, v, dst, src);
      queue[v].push_back(ori_tb_flit_pkg::make_flit(
                         c, h, {$urandom, $urandom, $urandom, $urandom, $urandom}));
    end
  endfunction

  function void auto_fill();
    if (auto_pct == 0) return;
    for (int unsigned v = 0; v < NumVc; v++) begin
      if (queue[v].size() < 8 && $urandom_range(99) < auto_pct) begin
        push_packet(v, $urandom_range(4, 1), $urandom_range(99) < poison_pct);
      end
    end
  endfunction

  // One cycle: avail = credit_avail of the cycle. Returns the grant in consume and the
  // offered flit (id -1: none).
  function void grant(input logic [NumVc-1:0] avail, output logic [NumVc-1:0] consume,
                      output int offer_id);
    int cand[$];
    int v;
    int id;
    consume = '0;
    id      = -1;
    auto_fill();
    for (int u = 0; u < NumVc; u++) if (avail[u] && queue[u].size() != 0) cand.push_back(u);
    if (cand.size() != 0 && $urandom_range(99) >= idle_pct) begin
      v          = cand[$urandom_range(cand.size()-1)];
      consume[v] = 1'b1;
      id         = next_id++;
      flits[id]  = queue[v].pop_front();
      hdr[id]    = int'(ori_tb_flit_pkg::flit_hdr_cw(c, flits[id]) & ((1 << c.hdr_w) - 1));
      granted[v]++;
    end
    pipe_id.push_back(id);
    offer_id = pipe_id.pop_front();
  endfunction

  // The flit as offered to the sender: its clean codewords with the damage given to it.
  function ori_tb_flit_pkg::flit_vec_t offered(int id);
    if (!pre_hdr.exists(id)) return flits[id];
    return flits[id] ^ ori_tb_flit_pkg::join_flit(
        c, ori_tb_flit_pkg::cw_vec_t'(pre_hdr[id]), pre_pl[id]
    );
  endfunction

  function int unsigned vc_of(int id);
    return ori_tb_flit_pkg::flit_hdr(c, flits[id]).vc;
  endfunction

endclass
