// ori_link_item: one flit on a link. flit is the flit as intended (encoded, see
// ori_tb_flit_pkg); flip_mask is XORed onto it on the wire by the driver (error injection after
// encoding); on_wire() is what the link carries. cycle is the cycle the flit is visible on the
// link (set by the driver, receiver or monitor that reports it); port is the reporting agent's
// port index; tag is free for the test (e.g. a packet number).
class ori_link_item;
  int unsigned                vc;
  ori_tb_flit_pkg::flit_vec_t flit;
  ori_tb_flit_pkg::flit_vec_t flip_mask;
  longint unsigned            cycle;
  int unsigned                port;
  int                         tag;

  function new(int unsigned item_vc = 0, ori_tb_flit_pkg::flit_vec_t item_flit = '0,
               int item_tag = -1);
    this.vc        = item_vc;
    this.flit      = item_flit;
    this.flip_mask = '0;
    this.cycle     = 0;
    this.port      = 0;
    this.tag       = item_tag;
  endfunction

  function ori_tb_flit_pkg::flit_vec_t on_wire();
    return flit ^ flip_mask;
  endfunction

  function ori_link_item copy();
    ori_link_item it;
    it           = new(vc, flit, tag);
    it.flip_mask = flip_mask;
    it.cycle     = cycle;
    it.port      = port;
    return it;
  endfunction

endclass
