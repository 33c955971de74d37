// ori_router_out_cb: forwards the flits the output receivers take to the scoreboard.
class ori_router_out_cb extends ori_link_cb;
  ori_router_sb sb;

  function new(ori_router_sb scoreboard);
    this.sb = scoreboard;
  endfunction

  virtual function void on_flit(int unsigned port, ori_link_item it);
    sb.on_out(port, it);
  endfunction

endclass
