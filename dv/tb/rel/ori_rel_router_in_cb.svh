// ori_rel_router_in_cb: hands the flits the input drivers send to the injection scoreboard.
class ori_rel_router_in_cb extends ori_link_cb;
  ori_rel_router_sb sb;

  function new(ori_rel_router_sb scoreboard);
    this.sb = scoreboard;
  endfunction

  virtual function void on_flit(int unsigned port, ori_link_item it);
    sb.on_in(port, it);
  endfunction

endclass
