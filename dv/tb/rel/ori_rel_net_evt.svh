// ori_rel_net_evt: one error event seen in the network injection bench: router (or the NI of
// that router when ni is set), input port, header or payload side, the event and its cycle.
class ori_rel_net_evt;
  int unsigned       router;
  int unsigned       port;
  bit                ni;
  bit                pl;
  ori_pkg::err_evt_t evt;
  longint unsigned   cycle;

  function new(int unsigned r, int unsigned p, bit at_ni, bit payload, ori_pkg::err_evt_t e,
               longint unsigned cyc);
    router = r;
    port   = p;
    ni     = at_ni;
    pl     = payload;
    evt    = e;
    cycle  = cyc;
  endfunction

  function string sprint();
    return $sformatf(
        "%s %0d port %0d %s %s vc %0d syndrome %h src %0d dst %0d (cycle %0d)",
        ni ? "NI" : "router",
        router,
        port,
        pl ? "payload" : "header",
        evt.kind.name(),
        evt.vc,
        evt.syndrome,
        evt.src,
        evt.dst,
        cycle
    );
  endfunction

endclass
