// ori_si_rx_pkt: one response packet taken from the SI under test, decoded: B or R, the
// destination (the manager it goes back to), the head fields and, for R, the beats.
class ori_si_rx_pkt;

  bit                         is_r;
  int unsigned                dst;
  bit          [         3:0] tag;
  bit          [         3:0] slot;
  bit          [         3:0] epoch;
  bit          [         1:0] resp;
  int unsigned                beats;
  bit                         last;
  bit          [         7:0] user;
  bit          [MaxDataW-1:0] data  [$];
  int unsigned                cycle;

  function string sprint();
    return $sformatf(
        "%s packet to %0d tag %0d slot %0d epoch %0d resp %0d beats %0d last %0d (cycle %0d)",
        is_r ? "R" : "B",
        dst,
        tag,
        slot,
        epoch,
        resp,
        beats,
        last,
        cycle
    );
  endfunction

endclass
