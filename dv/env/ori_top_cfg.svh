// ori_top_cfg: configuration object of the top-level environment: which fabric (the model's
// configuration index and the endpoint table of the shipped configuration), the virtual
// interfaces of every port, and the traffic and backpressure knobs the tests set. Endpoint
// data are derived from ori_pkg::cfg_t constants, never from the design.
class ori_top_cfg;

  // Fabric
  int model_cfg;  // 0 edge XY, 1 edge YX, 2 sensor hub
  int unsigned num_routers;
  int unsigned num_ep;
  int unsigned num_mi;
  int unsigned num_si;
  int unsigned mi_router[MaxPorts];
  int unsigned si_router[MaxPorts];
  int unsigned mi_ep[MaxPorts];  // endpoint index of MI m
  int unsigned si_ep[MaxPorts];
  bit mi_lite[MaxPorts];
  bit si_lite[MaxPorts];
  // AXI5 poison and data check at MI m and SI s (reference model's endpoint choice)
  bit mi_axi5[MaxPorts];
  bit si_axi5[MaxPorts];
  string mismatch[$];  // endpoints whose cfg_t AXI5 choice differs from the model's
  int unsigned ep_kind[ori_pkg::MaxRouters];
  int unsigned addr_w;
  int unsigned data_w;
  int unsigned id_w;
  int unsigned user_w;
  int unsigned flit_w;
  int unsigned vc_depth;
  int unsigned ring_size;
  int unsigned mesh_x;
  int unsigned mesh_y;
  int unsigned topo;
  int unsigned routing;
  bit [4:0] port_en[ori_pkg::MaxRouters];  // router ports present (configuration)
  ori_tb_flit_pkg::tb_cfg_t flit;  // flit widths, from the flit document's formulas
  bit link_retry;  // link layer with retry on every link (link document)
  int unsigned link_fwd_cw_w;  // forward control codeword width (link document, "Link words")
  int unsigned link_bwd_cw_w;  // backward codeword width
  int unsigned link_cred_w;  // width of one cumulative credit count
  // Ports
  virtual ori_axi_if mi_vif[MaxPorts];
  virtual ori_axi_if si_vif[MaxPorts];
  virtual ori_apb_if apb_vif;
  virtual ori_top_ctl_if ctl_vif;
  // Traffic knobs (virtual sequences)
  int unsigned txn_per_mi;  // transactions per manager
  int unsigned write_pct;  // percent writes
  int unsigned decerr_pct;  // percent requests to an unmapped address
  int unsigned slverr_pct;  // percent illegal bursts (AXI4 MIs)
  int unsigned partial_pct;
  int unsigned narrow_pct;
  int unsigned id_max;
  int unsigned max_outstanding;
  // Backpressure knobs: percent valid/ready at the managers and subordinates
  int unsigned mgr_valid_pct;
  int unsigned mgr_ready_pct;
  int unsigned sub_ready_pct;
  int unsigned sub_valid_pct;
  int unsigned sub_lat_min;
  int unsigned sub_lat_max;
  bit sub_interleave;
  // Logging
  bit log_txn;  // print every completed transaction with its cycles

  function new(ori_pkg::cfg_t cfg, int model_cfg);
    int unsigned m;
    int unsigned s;
    int unsigned e;
    this.model_cfg = model_cfg;
    num_routers    = ori_pkg::num_routers(cfg);
    num_ep         = ori_pkg::num_ep(cfg);
    num_mi         = ori_pkg::num_mi(cfg);
    num_si         = ori_pkg::num_si(cfg);
    addr_w         = cfg.axi_addr_w;
    data_w         = cfg.axi_data_w;
    id_w           = cfg.axi_id_w;
    user_w         = cfg.axi_user_w;
    flit_w         = cfg.flit_data_w;
    vc_depth       = cfg.vc_depth;
    ring_size      = cfg.ring_size;
    mesh_x         = cfg.mesh_x;
    mesh_y         = cfg.mesh_y;
    topo           = int'(cfg.topo);
    routing        = int'(cfg.routing);
    flit           = ori_tb_flit_pkg::tb_cfg(model_cfg);
    link_retry     = cfg.link_retry;
    link_fwd_cw_w  = ori_pkg::link_fwd_cw_w(cfg);
    link_bwd_cw_w  = ori_pkg::link_bwd_cw_w(cfg);
    link_cred_w    = ori_pkg::link_cred_w(cfg);
    m              = 0;
    s              = 0;
    e              = 0;
    for (int unsigned r = 0; r < ori_pkg::MaxRouters; r++) begin
      ep_kind[r] = int'(cfg.ep[r]);
      if (r >= num_routers) continue;
      port_en[r] = 5'(ori_pkg::port_en(cfg, r));
      if (ori_pkg::is_mi(cfg.ep[r])) begin
        mi_router[m] = r;
        mi_ep[m]     = e;
        mi_lite[m]   = (cfg.ep[r] == ori_pkg::EpMiAxiLite);
        mi_axi5[m]   = (ori_model_axi5_dpi_pkg::ori_model_axi5_on(model_cfg, int'(r)) != 0);
        m++;
      end
      if (ori_pkg::is_si(cfg.ep[r])) begin
        si_router[s] = r;
        si_ep[s]     = e;
        si_lite[s]   = (cfg.ep[r] == ori_pkg::EpSiAxiLite);
        si_axi5[s]   = (ori_model_axi5_dpi_pkg::ori_model_axi5_on(model_cfg, int'(r)) != 0);
        s++;
      end
      if (cfg.ep[r] != ori_pkg::EpNone) e++;
      if ((ori_model_axi5_dpi_pkg::ori_model_axi5_on(
              model_cfg, int'(r)
          ) != 0) != ori_pkg::ep_axi5(
              cfg, r
          )) begin
        mismatch.push_back($sformatf(
                           "router %0d: AXI5 %0d in the configuration, %0d in the model",
                           r,
                           ori_pkg::ep_axi5(
                               cfg, r
                           ),
                           ori_model_axi5_dpi_pkg::ori_model_axi5_on(
                               model_cfg, int'(r)
                           )
                           ));
      end
    end
    txn_per_mi      = 100;
    write_pct       = 50;
    decerr_pct      = 0;
    slverr_pct      = 0;
    partial_pct     = 30;
    narrow_pct      = 30;
    id_max          = 15;
    max_outstanding = 16;
    mgr_valid_pct   = 100;
    mgr_ready_pct   = 100;
    sub_ready_pct   = 100;
    sub_valid_pct   = 100;
    sub_lat_min     = 0;
    sub_lat_max     = 0;
    sub_interleave  = 1'b0;
    log_txn         = 1'b0;
  endfunction

  // SI index of a router, -1 when the router has no SI.
  function int si_of_router(int unsigned router);
    for (int unsigned s = 0; s < num_si; s++) if (si_router[s] == router) return int'(s);
    return -1;
  endfunction

  function int mi_of_router(int unsigned router);
    for (int unsigned m = 0; m < num_mi; m++) if (mi_router[m] == router) return int'(m);
    return -1;
  endfunction

  // Bins of the occupancy cover point: present router input ports x VCs x (depth + 1).
  function int unsigned occ_bins();
    int unsigned n;
    n = 0;
    for (int unsigned r = 0; r < num_routers; r++) begin
      for (int unsigned p = 0; p < 5; p++) if (port_en[r][p]) n += 3 * (vc_depth + 1);
    end
    return n;
  endfunction

  // Random backpressure on every channel (percent valid and ready) and random subordinate
  // latency; used by the random tests.
  function void set_random_backpressure();
    mgr_valid_pct  = 70;
    mgr_ready_pct  = 60;
    sub_ready_pct  = 60;
    sub_valid_pct  = 70;
    sub_lat_min    = 0;
    sub_lat_max    = 20;
    sub_interleave = 1'b1;
  endfunction

endclass
