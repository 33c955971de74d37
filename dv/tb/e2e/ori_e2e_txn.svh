// ori_e2e_txn: one end-to-end transaction: the manager agent's item, the manager that sent it,
// the expected outcome from the reference model (destination router, or a local SLVERR or
// DECERR at the MI) and whether the destination is an AXI4-Lite SI.
class ori_e2e_txn;

  ori_axi_item it;
  int unsigned mgr;  // index into the bench's manager list
  int          expect_code;  // destination router (>= 0), ExpectSlverr or ExpectDecerr
  bit          lite_si;
  bit          no_mem;  // an exclusive write to an AXI4-Lite SI: memory not compared

  function new(ori_axi_item item, int unsigned mgr_idx, int code, bit to_lite_si);
    it          = item;
    mgr         = mgr_idx;
    expect_code = code;
    lite_si     = to_lite_si;
    this.no_mem = 1'b0;
  endfunction

endclass
