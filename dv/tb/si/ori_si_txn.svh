// ori_si_txn: one transaction as a manager interface would send it to the SI under test:
// source node, direction, tag and address fields, the write beats, and the faults the test
// applies to its packets (poisoned beats, a truncated W packet, a poisoned AW head, a W packet
// or an AW packet lost in the network), with the {slot, epoch} its MI gave it (the MI's
// outstanding-table slot and that slot's epoch), and whether the SI answers it itself
// (fenced or quiesced: SLVERR, never issued to the subordinate).
// exp_strb() gives the WSTRB the SI must drive for each beat (zero for a poisoned beat, for
// every beat from the truncation point on and for every beat of a write whose W packet was
// lost).
class ori_si_txn;

  int unsigned                src;
  bit                         is_write;
  bit          [         3:0] tag;
  bit          [         7:0] len;
  bit          [         2:0] size;
  bit          [         1:0] burst;
  bit                         lock;
  bit          [         3:0] cache;
  bit          [         2:0] prot;
  bit          [         3:0] qos;
  bit          [         7:0] user;
  bit          [        63:0] addr;
  bit          [MaxDataW-1:0] wdata                                                            [$];
  bit          [MaxStrbW-1:0] wstrb                                                            [$];
  bit          [         7:0] wuser                                                            [$];
  bit                         partial;
  // Faults
  bit                         poison_beat                                                      [$];
  int                         trunc_at;  // -1: none; else the beat replaced by a poisoned tail
  bit                         aw_poison;
  bit                         w_lost;  // the W packet is not sent
  bit                         aw_lost;  // the AW packet is not sent
  bit          [         3:0] slot;
  bit          [         3:0] epoch;
  bit                         si_answer;  // answered SLVERR by the SI (fence or quiesce)
  int unsigned                serial;

  function new();
    trunc_at  = -1;
    aw_poison = 1'b0;
    w_lost    = 1'b0;
    aw_lost   = 1'b0;
    slot      = '0;
    epoch     = '0;
    si_answer = 1'b0;
    partial   = 1'b0;
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function bit faulty();
    if (trunc_at >= 0 || w_lost) return 1'b1;
    foreach (poison_beat[k]) if (poison_beat[k]) return 1'b1;
    return 1'b0;
  endfunction

  function bit [MaxStrbW-1:0] exp_strb(int unsigned k);
    if (w_lost) return '0;
    if (trunc_at >= 0 && k >= trunc_at) return '0;
    if (poison_beat[k]) return '0;
    return wstrb[k];
  endfunction

  function string sprint();
    return $sformatf(
        "%s#%0d src=%0d tag=%0d slot=%0d epoch=%0d addr=%0h len=%0d size=%0d burst=%0d lock=%0d",
        is_write ? "W" : "R",
        serial,
        src,
        tag,
        slot,
        epoch,
        addr,
        len,
        size,
        burst,
        lock
    );
  endfunction

endclass
