// ori_axi_item: one AXI4 transaction as the agents see it: the address phase, the write beats
// as sent (data, strobes, user, WLAST position), the responses as received, the expected
// responses a scoreboard fills in, and cycle stamps. AXI5: the poison of every W and R beat
// (as driven or as received), and the check-bit errors a manager or subordinate agent injects
// (flipped check bits of a beat's lanes or of the address bytes).
class ori_axi_item;

  bit                            is_write;
  int unsigned                   serial;
  // Address phase
  bit          [     MaxIdW-1:0] id;
  bit          [   MaxAddrW-1:0] addr;
  bit          [            7:0] len;
  bit          [            2:0] size;
  bit          [            1:0] burst;
  bit                            lock;
  bit          [            3:0] cache;
  bit          [            2:0] prot;
  bit          [            3:0] qos;
  bit          [            3:0] region;
  bit          [   MaxUserW-1:0] user;
  // Write beats. w_beats beats are sent with WLAST on the last of them (normally len + 1;
  // different on purpose for WLAST-mismatch tests, with zero data past the filled beats).
  bit          [   MaxDataW-1:0] wdata        [$];
  bit          [   MaxStrbW-1:0] wstrb        [$];
  bit          [   MaxUserW-1:0] wuser        [$];
  int unsigned                   w_beats;
  // AXI5: WPOISON per beat (to drive, or as received at a subordinate), WDATACHK bits flipped
  // per beat by the manager, AxADDRCHK bits flipped by the manager
  bit          [ MaxPoisonW-1:0] wpoison      [$];
  bit          [   MaxStrbW-1:0] wchk_flip    [$];
  bit          [MaxAddrChkW-1:0] addrchk_flip;
  // Received responses: one B (resp[0], buser) or the R beats in order.
  bit          [            1:0] resp         [$];
  bit          [   MaxDataW-1:0] rdata        [$];
  bit                            rlast        [$];
  bit          [   MaxUserW-1:0] ruser        [$];
  bit          [   MaxUserW-1:0] buser;
  // AXI5: RPOISON per beat (as received at a manager, or as driven by a subordinate), RDATACHK
  // bits flipped per beat by the subordinate
  bit          [ MaxPoisonW-1:0] rpoison      [$];
  bit          [   MaxStrbW-1:0] rchk_flip    [$];
  // Expected responses, filled by a scoreboard: exp_known once they are final.
  bit                            exp_known;
  bit          [            1:0] exp_resp     [$];
  bit          [   MaxDataW-1:0] exp_rdata    [$];
  // Cycle stamps (ori_axi_if cycle): address handshake, first and last response.
  int unsigned                   t_addr;
  int unsigned                   t_first;
  int unsigned                   t_done;
  // Subordinate agent bookkeeping: cycle the response is due, R beats sent.
  int unsigned                   t_due;
  int unsigned                   r_sent;
  bit                            addr_done;
  bit                            w_done;
  bit                            done;

  function new();
    w_beats      = 0;
    addrchk_flip = '0;
    exp_known    = 1'b0;
    addr_done    = 1'b0;
    w_done       = 1'b0;
    done         = 1'b0;
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  // AXI5: any WPOISON bit on beat k (as driven or received); any RPOISON bit on beat k.
  function bit wpoison_at(int unsigned k);
    return k < wpoison.size() && wpoison[k] != '0;
  endfunction

  function bit rpoison_at(int unsigned k);
    return k < rpoison.size() && rpoison[k] != '0;
  endfunction

  function bit wchk_err_at(int unsigned k);
    return k < wchk_flip.size() && wchk_flip[k] != '0;
  endfunction

  function bit rchk_err_at(int unsigned k);
    return k < rchk_flip.size() && rchk_flip[k] != '0;
  endfunction

  function string sprint();
    return $sformatf(
        "%s#%0d id=%0h addr=%0h len=%0d size=%0d burst=%0d",
        is_write ? "W" : "R",
        serial,
        id,
        addr,
        len,
        size,
        burst
    );
  endfunction

endclass
