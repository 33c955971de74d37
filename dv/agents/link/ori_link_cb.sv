// ori_link_cb: observer of link agents. Extend it and override the functions needed; register
// an object with an agent's add_cb(). Called from the agent's clock-edge step, so a callback
// must not block.
//   on_flit(port, it):            a flit visible on the link in cycle it.cycle (for a driver:
//                                 the flit it drives; for a receiver or monitor: the flit seen)
//   on_credit(port, credit, cyc): credits visible on the link in cycle cyc (nonzero only)
// The default bodies ignore their arguments.
/* verilator lint_off UNUSEDSIGNAL */
virtual class ori_link_cb;

  virtual function void on_flit(int unsigned port, ori_link_item it);
  endfunction

  virtual function void on_credit(int unsigned port, logic [ori_tb_flit_pkg::NumVc-1:0] credit,
                                  longint unsigned cyc);
  endfunction

endclass
/* verilator lint_on UNUSEDSIGNAL */
