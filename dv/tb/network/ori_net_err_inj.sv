// ori_net_err_inj: random uncorrectable errors on every link of the network bench, for the
// figures with the link layer on (+NET_INJ_PER=n, n flits per error and link on average; 0 or
// absent: off). Per sending port (router output port 0..4 that the topology has, NI injection
// port of every endpoint) it counts the flits that leave the port (port_perf_t.flit,
// ni_perf_t.inj); after a gap drawn uniformly from n/2 .. 3n/2 flits it arms a next-flit
// injection (ori_pkg::inj_t) of a random VC with two random bits of the header codeword or of
// the payload codeword (half each), which the sender applies to the next flit of that VC as it
// enters the link register, and holds the arm until the port's fire output shows the flit
// flipped. The gap of at least n/2 flits keeps two injections of one link apart, so that each
// fired injection is one error the receiver sees on a current word (link document,
// "Receiver"): one LinkErrHdr or LinkErrPl event at the receiving end and one replay started
// by the sender. en_i gates the arming (the zero-load pass of the perf test runs without
// errors); an armed injection stays armed until it fires. fires_q counts the firings per
// sending port; n_fired, n_hdr and n_flits the totals. The arm changes by nonblocking
// assignment at the clock edge, so the sender sees it from the next cycle on, as a register.
module ori_net_err_inj #(
    parameter  ori_pkg::cfg_t Cfg        = ori_pkg::cfg_t'('0),
    localparam int unsigned   NumEp      = ori_pkg::num_ep(Cfg),
    localparam int unsigned   NumRouters = ori_pkg::num_routers(Cfg),
    localparam int unsigned   NumPorts   = ori_pkg::NumPorts
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               en_i,
    // Routers: flits leaving each output port, injection and its fire
    input  ori_pkg::port_perf_t [NumRouters-1:0][NumPorts-1:0] net_perf_i,
    output ori_pkg::inj_t       [NumRouters-1:0][NumPorts-1:0] net_inj_o,
    input  logic                [NumRouters-1:0][NumPorts-1:0] net_fire_i,
    // NI flit ports by endpoint: flits injected, injection and its fire
    input  ori_pkg::ni_perf_t   [     NumEp-1:0]               ni_perf_i,
    output ori_pkg::inj_t       [     NumEp-1:0]               ni_inj_o,
    input  logic                [     NumEp-1:0]               ni_fire_i
);
  import ori_pkg::*;

  // Sending ports: router r output p at index r * NumPorts + p, NI e at NumRouters * NumPorts + e.
  localparam int unsigned NumSenders = NumRouters * NumPorts + NumEp;
  localparam int unsigned HdrCwW = hdr_w(Cfg) + hdr_chk_w(Cfg);
  localparam int unsigned PlCwW = Cfg.flit_data_w + pl_chk_w(Cfg);

  int unsigned     per;
  inj_t            inj_q   [NumSenders];
  int unsigned     gap_q   [NumSenders];
  bit              present [NumSenders];
  longint unsigned fires_q [NumSenders];
  longint unsigned n_fired;
  longint unsigned n_hdr;
  longint unsigned n_flits;

  function automatic int unsigned draw_gap();
    return per / 2 + $urandom_range(per);
  endfunction

  // A random two-bit mask inside a codeword of n bits.
  function automatic logic [127:0] two_bits(input int unsigned n);
    logic        [127:0] m;
    int unsigned         a;
    int unsigned         b;
    m    = '0;
    a    = $urandom_range(n - 1);
    m[a] = 1'b1;
    do b = $urandom_range(n - 1); while (b == a);
    m[b] = 1'b1;
    return m;
  endfunction

  function automatic inj_t draw_inj();
    inj_t x;
    x     = '0;
    x.arm = 1'b1;
    x.vc  = 2'($urandom_range(num_vc(Cfg) - 1));
    if ($urandom_range(1) == 1) x.hdr_mask = InjHdrMaskW'(two_bits(HdrCwW));
    else x.pl_mask = InjPlMaskW'(two_bits(PlCwW));
    return x;
  endfunction

  initial begin
    if (!$value$plusargs("NET_INJ_PER=%d", per)) per = 0;
    n_fired = 0;
    n_hdr   = 0;
    n_flits = 0;
    for (int unsigned s = 0; s < NumSenders; s++) begin
      inj_q[s]   = '0;
      fires_q[s] = 0;
      present[s] = (s >= NumRouters * NumPorts) || port_en(Cfg, s / NumPorts) [s%NumPorts];
      gap_q[s]   = (per == 0) ? 0 : draw_gap();
    end
  end

  function automatic bit flit_sent(input int unsigned s);
    if (s < NumRouters * NumPorts) return net_perf_i[s/NumPorts][s%NumPorts].flit;
    return |ni_perf_i[s-NumRouters*NumPorts].inj;
  endfunction

  function automatic bit fired(input int unsigned s);
    if (s < NumRouters * NumPorts) return net_fire_i[s/NumPorts][s%NumPorts];
    return ni_fire_i[s-NumRouters*NumPorts];
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && per != 0) begin
      for (int unsigned s = 0; s < NumSenders; s++) begin
        if (!present[s]) continue;
        if (flit_sent(s)) n_flits++;
        if (inj_q[s].arm) begin
          if (fired(s)) begin
            fires_q[s]++;
            n_fired++;
            if (inj_q[s].hdr_mask != '0) n_hdr++;
            inj_q[s] <= '0;
            gap_q[s] = draw_gap();
          end
        end else begin
          if (flit_sent(s) && gap_q[s] > 0) gap_q[s]--;
          if (gap_q[s] == 0 && en_i) inj_q[s] <= draw_inj();
        end
      end
    end
  end

  for (genvar r = 0; r < NumRouters; r++) begin : g_rtr
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign net_inj_o[r][p] = inj_q[r*NumPorts+p];
    end
  end

  for (genvar e = 0; e < NumEp; e++) begin : g_ep
    assign ni_inj_o[e] = inj_q[NumRouters*NumPorts+e];
  end

endmodule
