// ori_tb_flit_pkg: testbench flit helpers, written from the flit document (flit fields,
// "SECDED code", "Link") independently of the RTL.
//   - tb_cfg(idx): widths of a configuration index (0 edge XY, 1 edge YX, 2 sensor hub,
//     3 test ring of six routers), derived here from the specification's formulas;
//   - secded_encode / secded_decode: the team's Hsiao code for any k, the parity-check matrix
//     built at run time from the specification's column rule;
//   - hdr_pack / hdr_unpack, make_flit and the codeword accessors: a flit is a flit_vec_t with
//     the configuration's layout {hdr_chk, hdr, pl_chk, payload} in its low flit_w bits;
//   - hdr_flip / pl_flip: flit-vector masks that flip one header or payload codeword bit.
// Tests compare $bits() of the design's flit type with tb_cfg(idx).flit_w at start-up.
// Helpers take the whole configuration struct and wide argument vectors; each reads only the
// fields and bits its configuration uses.
/* verilator lint_off UNUSEDSIGNAL */
package ori_tb_flit_pkg;

  // Bounds: up to 32 routers (5-bit node IDs) and 128 payload bits.
  localparam int unsigned MaxFlitW = 192;
  localparam int unsigned MaxCwW = 160;
  localparam int unsigned MaxChkW = 8;
  localparam int unsigned NumVc = 3;
  localparam int unsigned MaxNodeW = 5;

  typedef logic [MaxFlitW-1:0] flit_vec_t;
  typedef logic [MaxCwW-1:0] cw_vec_t;

  // Header fields, unpacked from the configuration's header layout.
  typedef struct packed {
    logic                head;
    logic                tail;
    logic                poison;
    logic [1:0]          vc;
    logic [MaxNodeW-1:0] dst;
    logic [MaxNodeW-1:0] src;
  } tb_hdr_t;

  // Widths of one configuration.
  typedef struct packed {
    int unsigned idx;
    int unsigned num_routers;
    int unsigned node_w;
    int unsigned vc_w;
    int unsigned hdr_w;
    int unsigned hdr_chk_w;
    int unsigned hdr_cw_w;
    int unsigned data_w;
    int unsigned pl_chk_w;
    int unsigned pl_cw_w;
    int unsigned flit_w;
    int unsigned vc_depth;
    int unsigned ni_depth;
  } tb_cfg_t;

  // Result of a SECDED decode: corrected codeword (data passed through when uncorrectable).
  typedef struct packed {
    cw_vec_t            cw;
    logic [MaxChkW-1:0] syndrome;
    logic               single;
    logic               uncorr;
  } secded_res_t;

  function automatic int unsigned clog2_min1(input int unsigned value);
    int unsigned w;
    w = 1;
    while ((1 << w) < value) w++;
    return w;
  endfunction

  function automatic int unsigned popcount(input int unsigned value);
    int unsigned n;
    n = 0;
    for (int unsigned b = 0; b < 32; b++) n += (value >> b) & 1;
    return n;
  endfunction

  // Check bits for k data bits: smallest r with 2^(r-1) >= k + r.
  function automatic int unsigned secded_r(input int unsigned k);
    int unsigned r;
    r = 2;
    while ((1 << (r - 1)) < (k + r)) r++;
    return r;
  endfunction

  // Configuration widths from the flit document's formulas and the configurations' sizes
  // (architecture document, section 1; model document, "Configurations").
  function automatic tb_cfg_t tb_cfg(input int unsigned idx);
    tb_cfg_t c;
    c.idx = idx;
    unique case (idx)
      0, 1: begin
        c.num_routers = 16;
        c.data_w      = 64;
        c.vc_depth    = 6;
        c.ni_depth    = 6;
      end
      2: begin
        c.num_routers = 8;
        c.data_w      = 32;
        c.vc_depth    = 4;
        c.ni_depth    = 4;
      end
      default: begin
        c.num_routers = 6;
        c.data_w      = 32;
        c.vc_depth    = 4;
        c.ni_depth    = 4;
      end
    endcase
    c.node_w    = clog2_min1(c.num_routers);
    c.vc_w      = clog2_min1(NumVc);
    c.hdr_w     = 3 + c.vc_w + 2 * c.node_w;
    c.hdr_chk_w = secded_r(c.hdr_w);
    c.hdr_cw_w  = c.hdr_w + c.hdr_chk_w;
    c.pl_chk_w  = secded_r(c.data_w);
    c.pl_cw_w   = c.data_w + c.pl_chk_w;
    c.flit_w    = c.hdr_cw_w + c.pl_cw_w;
    return c;
  endfunction

  // Parity-check columns of the data bits for k data bits and r = secded_r(k) check bits:
  // data bit i takes the i-th r-bit value of odd population count >= 3, ordered by population
  // count, then by value. Built once per k on first use.
  int unsigned col_cache[MaxCwW+1][MaxCwW];
  bit col_built[MaxCwW+1];

  function automatic void build_cols(input int unsigned k);
    int unsigned r;
    int unsigned count;
    if (col_built[k]) return;
    r     = secded_r(k);
    count = 0;
    for (int unsigned w = 3; w <= r; w += 2) begin
      for (int unsigned v = 0; v < (1 << r); v++) begin
        if (popcount(v) == w && count < k) begin
          col_cache[k][count] = v;
          count++;
        end
      end
    end
    col_built[k] = 1'b1;
  endfunction

  // Column of codeword bit b (data bits 0..k-1, then check bits).
  function automatic int unsigned secded_col(input int unsigned k, input int unsigned b);
    build_cols(k);
    return (b < k) ? col_cache[k][b] : (1 << (b - k));
  endfunction

  // Check bits of k data bits.
  function automatic logic [MaxChkW-1:0] secded_chk(input cw_vec_t data, input int unsigned k);
    logic [MaxChkW-1:0] chk;
    build_cols(k);
    chk = '0;
    for (int unsigned i = 0; i < k; i++) begin
      if (data[i]) chk ^= MaxChkW'(col_cache[k][i]);
    end
    return chk;
  endfunction

  // Codeword {chk, data[k-1:0]} in the low k + r bits.
  function automatic cw_vec_t secded_encode(input cw_vec_t data, input int unsigned k);
    cw_vec_t cw;
    cw = '0;
    for (int unsigned i = 0; i < k; i++) cw[i] = data[i];
    cw |= cw_vec_t'(secded_chk(data, k)) << k;
    return cw;
  endfunction

  // Syndrome H * c; correction of a single-bit error; uncorr for any other nonzero syndrome.
  function automatic secded_res_t secded_decode(input cw_vec_t cw, input int unsigned k);
    secded_res_t               res;
    int unsigned               r;
    logic        [MaxChkW-1:0] recv_chk;
    r            = secded_r(k);
    recv_chk     = MaxChkW'((cw >> k) & ((cw_vec_t'(1) << r) - 1));
    res.syndrome = secded_chk(cw, k) ^ recv_chk;
    res.cw       = cw & ((cw_vec_t'(1) << (k + r)) - 1);
    res.single   = 1'b0;
    res.uncorr   = 1'b0;
    if (res.syndrome != '0) begin
      for (int unsigned b = 0; b < k + r; b++) begin
        if (MaxChkW'(secded_col(k, b)) == res.syndrome) begin
          res.cw[b]  = ~res.cw[b];
          res.single = 1'b1;
        end
      end
      res.uncorr = !res.single;
    end
    return res;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Header and flit layout
  // ------------------------------------------------------------------------------------------
  function automatic cw_vec_t hdr_pack(input tb_cfg_t c, input tb_hdr_t h);
    cw_vec_t     v;
    int unsigned nw;
    nw = c.node_w;
    v  = cw_vec_t'(h.src) & ((cw_vec_t'(1) << nw) - 1);
    v |= (cw_vec_t'(h.dst) & ((cw_vec_t'(1) << nw) - 1)) << nw;
    v |= cw_vec_t'(h.vc) << (2 * nw);
    v |= cw_vec_t'(h.poison) << (2 * nw + c.vc_w);
    v |= cw_vec_t'(h.tail) << (2 * nw + c.vc_w + 1);
    v |= cw_vec_t'(h.head) << (2 * nw + c.vc_w + 2);
    return v;
  endfunction

  function automatic tb_hdr_t hdr_unpack(input tb_cfg_t c, input cw_vec_t v);
    tb_hdr_t     h;
    int unsigned nw;
    nw       = c.node_w;
    h.src    = MaxNodeW'(v & ((cw_vec_t'(1) << nw) - 1));
    h.dst    = MaxNodeW'((v >> nw) & ((cw_vec_t'(1) << nw) - 1));
    h.vc     = 2'((v >> (2 * nw)) & ((cw_vec_t'(1) << c.vc_w) - 1));
    h.poison = v[2*nw+c.vc_w];
    h.tail   = v[2*nw+c.vc_w+1];
    h.head   = v[2*nw+c.vc_w+2];
    return h;
  endfunction

  function automatic tb_hdr_t make_hdr(input bit head, input bit tail, input bit poison,
                                       input int unsigned vc, input int unsigned dst,
                                       input int unsigned src);
    tb_hdr_t h;
    h.head   = head;
    h.tail   = tail;
    h.poison = poison;
    h.vc     = 2'(vc);
    h.dst    = MaxNodeW'(dst);
    h.src    = MaxNodeW'(src);
    return h;
  endfunction

  // Flit from a header and a payload, both encoded.
  function automatic flit_vec_t make_flit(input tb_cfg_t c, input tb_hdr_t h,
                                          input cw_vec_t payload);
    cw_vec_t hdr_cw;
    cw_vec_t pl_cw;
    hdr_cw = secded_encode(hdr_pack(c, h), c.hdr_w);
    pl_cw  = secded_encode(payload & ((cw_vec_t'(1) << c.data_w) - 1), c.data_w);
    return (flit_vec_t'(hdr_cw) << c.pl_cw_w) | flit_vec_t'(pl_cw);
  endfunction

  function automatic cw_vec_t flit_hdr_cw(input tb_cfg_t c, input flit_vec_t f);
    return cw_vec_t'((f >> c.pl_cw_w) & ((flit_vec_t'(1) << c.hdr_cw_w) - 1));
  endfunction

  function automatic cw_vec_t flit_pl_cw(input tb_cfg_t c, input flit_vec_t f);
    return cw_vec_t'(f & ((flit_vec_t'(1) << c.pl_cw_w) - 1));
  endfunction

  // Header fields as carried (no correction).
  function automatic tb_hdr_t flit_hdr(input tb_cfg_t c, input flit_vec_t f);
    return hdr_unpack(c, flit_hdr_cw(c, f));
  endfunction

  function automatic cw_vec_t flit_payload(input tb_cfg_t c, input flit_vec_t f);
    return flit_pl_cw(c, f) & ((cw_vec_t'(1) << c.data_w) - 1);
  endfunction

  function automatic flit_vec_t join_flit(input tb_cfg_t c, input cw_vec_t hdr_cw,
                                          input cw_vec_t pl_cw);
    return (flit_vec_t'(hdr_cw) << c.pl_cw_w) | flit_vec_t'(pl_cw);
  endfunction

  function automatic secded_res_t flit_hdr_decode(input tb_cfg_t c, input flit_vec_t f);
    return secded_decode(flit_hdr_cw(c, f), c.hdr_w);
  endfunction

  function automatic secded_res_t flit_pl_decode(input tb_cfg_t c, input flit_vec_t f);
    return secded_decode(flit_pl_cw(c, f), c.data_w);
  endfunction

  // Mask of flit bit b of the header codeword (b < hdr_cw_w) / payload codeword (b < pl_cw_w).
  function automatic flit_vec_t hdr_flip(input tb_cfg_t c, input int unsigned b);
    return flit_vec_t'(1) << (c.pl_cw_w + b);
  endfunction

  function automatic flit_vec_t pl_flip(input tb_cfg_t c, input int unsigned b);
    return flit_vec_t'(1) << b;
  endfunction

  // Mask of the configuration's flit bits.
  function automatic flit_vec_t flit_mask(input tb_cfg_t c);
    return (flit_vec_t'(1) << c.flit_w) - 1;
  endfunction

  // Same flit with its header replaced (re-encoded), payload codeword kept as it is.
  function automatic flit_vec_t replace_hdr(input tb_cfg_t c, input flit_vec_t f, input tb_hdr_t h);
    return join_flit(c, secded_encode(hdr_pack(c, h), c.hdr_w), flit_pl_cw(c, f));
  endfunction

  function automatic string hdr_str(input tb_hdr_t h);
    return $sformatf(
        "{head %0d tail %0d poison %0d vc %0d dst %0d src %0d}",
        h.head,
        h.tail,
        h.poison,
        h.vc,
        h.dst,
        h.src
    );
  endfunction

endpackage
/* verilator lint_on UNUSEDSIGNAL */
