// ori_si_txn: one transaction as a manager interface would send it to the SI under test:
// source node, direction, tag and address fields, the write beats, and the faults the test
// applies to its packets (poisoned beats, a truncated W packet, a poisoned AW head, a W packet
// or an AW packet lost in the network), with the {slot, epoch} its MI gave it (the MI's
// outstanding-table slot and that slot's epoch), and whether the SI answers it itself
// (fenced or quiesced: SLVERR, never issued to the subordinate).
// exp_strb() gives the WSTRB the SI must drive for each beat (zero for every beat after the
// truncating tail, for the truncated beat itself when it spans several flits, for every beat
// of a write whose W packet was lost, and for a poisoned beat at an SI without the AXI5
// extensions; a truncating tail that carries a whole beat is a poisoned beat); exp_wpoison() whether the beat carries WPOISON
// (a poisoned beat at an SI with them) and exp_bresp() the BRESP the SI answers, from the AXI5
// model (ori_model_axi5_w_beat, ori_model_axi5_bresp) for poisoned beats. axi5_si: the SI under
// test carries the extensions (set once by the test).
class ori_si_txn;

  int unsigned src;
  bit is_write;
  bit [3:0] tag;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [7:0] user;
  bit [63:0] addr;
  bit [MaxDataW-1:0] wdata[$];
  bit [MaxStrbW-1:0] wstrb[$];
  bit [7:0] wuser[$];
  bit partial;
  // Faults
  bit poison_beat[$];
  int trunc_at;  // -1: none; else the beat replaced by a poisoned tail
  bit aw_poison;
  bit w_lost;  // the W packet is not sent
  bit aw_lost;  // the AW packet is not sent
  bit [3:0] slot;
  bit [3:0] epoch;
  bit si_answer;  // answered SLVERR by the SI (fence or quiesce)
  int unsigned serial;
  static bit axi5_si = 1'b0;
  static int unsigned fpb = 1;  // flits per W beat of the configuration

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

  // Beat k arrives poisoned: a poisoned beat, or the beat whose flit closes a truncated packet
  // when that flit is the whole beat (one flit per beat; the beat then arrives complete).
  function bit beat_poisoned(int unsigned k);
    if (k < poison_beat.size() && poison_beat[k]) return 1'b1;
    return trunc_at >= 0 && k == trunc_at && fpb == 1;
  endfunction

  // Beat k never arrives (or arrives incomplete): after the truncating tail, the truncated beat
  // itself when it spans several flits, every beat of a lost W packet.
  function bit beat_missing(int unsigned k);
    if (w_lost) return 1'b1;
    if (trunc_at < 0) return 1'b0;
    return k > trunc_at || (k == trunc_at && fpb > 1);
  endfunction

  // The W packet ends before its last beat (a tail on the last beat's only flit ends it in place).
  function bit truncated();
    return trunc_at >= 0 && (trunc_at < int'(len) || fpb > 1);
  endfunction

  function bit [MaxStrbW-1:0] exp_strb(int unsigned k);
    if (beat_missing(k)) return '0;
    if (beat_poisoned(k) && (w5(k) & ori_model_axi5_dpi_pkg::W5StrbZero) != 0) return '0;
    return wstrb[k];
  endfunction

  // Model outcome of beat k, poisoned in the network (the MI's extensions do not enter: the
  // bench stands for the MI and the network).
  function int w5(int unsigned k);
    return ori_model_axi5_dpi_pkg::ori_model_axi5_w_beat(1, int'(axi5_si), 0, 0,
                                                         int'(beat_poisoned(k)));
  endfunction

  function bit exp_wpoison(int unsigned k);
    if (beat_missing(k) || !beat_poisoned(k)) return 1'b0;
    return (w5(k) & ori_model_axi5_dpi_pkg::W5SubPoison) != 0;
  endfunction

  // BRESP of a write that reached the subordinate, which answered sub_resp: SLVERR for a
  // truncated or lost W packet (with or without the extensions), else the model's.
  function bit [1:0] exp_bresp(bit [1:0] sub_resp);
    bit any_poison;
    if (truncated() || w_lost) return ori_pkg::AxiRespSlverr;
    any_poison = 1'b0;
    for (int unsigned k = 0; k < beats(); k++) if (beat_poisoned(k)) any_poison = 1'b1;
    return 2'(ori_model_axi5_dpi_pkg::ori_model_axi5_bresp(
        int'(axi5_si), int'(any_poison), int'(sub_resp)
    ));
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
