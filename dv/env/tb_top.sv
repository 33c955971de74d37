// tb: top-level bench of the edge-compute (CfgSel 0 XY, 1 YX: ori_noc_edge) or sensor-hub
// (CfgSel 2: ori_noc_hub) fabric. Clocks: NoC 500 MHz, every endpoint 400 MHz, APB 100 MHz,
// each with a random phase from the simulation seed. Every MI port has an AXI manager agent
// and every SI port a memory-backed subordinate agent (ori_axi_if plus adapters to the
// configuration's AXI structs), each port an ori_axi_checker (burst rules off at the MIs,
// which are sent illegal bursts on purpose); the APB port has the APB agent. Link probes on
// the endpoint links feed the VC-occupancy covergroup. The test class named by +top_test runs
// in ori_top_env_pkg; a watchdog (+top_timeout_us, default 3000 us of simulated time) ends a
// hung run with TEST FAILED.
module tb #(
    parameter int unsigned CfgSel = 0
);

  import ori_top_env_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel);
  localparam bit IsHub = (CfgSel == 2);
  localparam int unsigned NumEp = ori_pkg::num_ep(Cfg);
  localparam int unsigned NumMi = ori_pkg::num_mi(Cfg);
  localparam int unsigned NumSi = ori_pkg::num_si(Cfg);
  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned UserW = Cfg.axi_user_w;
  localparam int unsigned StrbW = DataW / 8;

  // Endpoint index of the n-th MI (want_mi) or SI, in ascending router order.
  function automatic int unsigned ep_of(input bit want_mi, input int unsigned n);
    int unsigned e;
    int unsigned k;
    e = 0;
    k = 0;
    for (int unsigned r = 0; r < ori_pkg::num_routers(Cfg); r++) begin
      if (Cfg.ep[r] == ori_pkg::EpNone) continue;
      if ((want_mi && ori_pkg::is_mi(Cfg.ep[r])) || (!want_mi && ori_pkg::is_si(Cfg.ep[r]))) begin
        if (k == n) return e;
        k++;
      end
      e++;
    end
    return 0;
  endfunction

  function automatic bit lite_of(input bit want_mi, input int unsigned n);
    int unsigned k;
    k = 0;
    for (int unsigned r = 0; r < ori_pkg::num_routers(Cfg); r++) begin
      if ((want_mi && ori_pkg::is_mi(Cfg.ep[r])) || (!want_mi && ori_pkg::is_si(Cfg.ep[r]))) begin
        if (k == n)
          return (Cfg.ep[r] == ori_pkg::EpMiAxiLite) || (Cfg.ep[r] == ori_pkg::EpSiAxiLite);
        k++;
      end
    end
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Clocks, resets
  // ------------------------------------------------------------------------------------------
  logic             clk_noc;
  logic             clk_cfg;
  logic [NumEp-1:0] clk_ep;

  initial begin
    clk_noc = 1'b0;
    #($urandom_range(1999) * 0.001);
    forever #1 clk_noc = ~clk_noc;
  end

  initial begin
    clk_cfg = 1'b0;
    #($urandom_range(9999) * 0.001);
    forever #5 clk_cfg = ~clk_cfg;
  end

  for (genvar e = 0; e < NumEp; e++) begin : g_clk_ep
    initial begin
      clk_ep[e] = 1'b0;
      #($urandom_range(2499) * 0.001);
      forever #1.25 clk_ep[e] = ~clk_ep[e];
    end
  end

  ori_top_ctl_if ctl (
      .clk_noc(clk_noc),
      .clk_cfg(clk_cfg)
  );

  logic [NumEp-1:0] rst_ep_n;
  assign rst_ep_n = ctl.rst_ep_n[NumEp-1:0];

  // ------------------------------------------------------------------------------------------
  // Ports: agent interfaces, checkers, struct bundles of both configurations' types
  // ------------------------------------------------------------------------------------------
  virtual ori_axi_if                        mi_vif       [NumMi];
  virtual ori_axi_if                        si_vif       [NumSi];

  ori_edge_types_pkg::axi_req_t [NumMi-1:0] edge_mi_req;
  ori_edge_types_pkg::axi_rsp_t [NumMi-1:0] edge_mi_rsp;
  ori_edge_types_pkg::axi_req_t [NumSi-1:0] edge_si_req;
  ori_edge_types_pkg::axi_rsp_t [NumSi-1:0] edge_si_rsp;
  ori_edge_types_pkg::apb_req_t             edge_apb_req;
  ori_edge_types_pkg::apb_rsp_t             edge_apb_rsp;
  ori_hub_types_pkg::axi_req_t  [NumMi-1:0] hub_mi_req;
  ori_hub_types_pkg::axi_rsp_t  [NumMi-1:0] hub_mi_rsp;
  ori_hub_types_pkg::axi_req_t  [NumSi-1:0] hub_si_req;
  ori_hub_types_pkg::axi_rsp_t  [NumSi-1:0] hub_si_rsp;
  ori_hub_types_pkg::apb_req_t              hub_apb_req;
  ori_hub_types_pkg::apb_rsp_t              hub_apb_rsp;

  ori_apb_if apb_if (
      .clk_i (clk_cfg),
      .rst_ni(ctl.rst_cfg_n)
  );

  if (IsHub) begin : g_apb_hub
    ori_apb_if_adapter #(
        .AddrW    (32),
        .apb_req_t(ori_hub_types_pkg::apb_req_t),
        .apb_rsp_t(ori_hub_types_pkg::apb_rsp_t)
    ) u_adapter (
        .bus      (apb_if),
        .apb_req_o(hub_apb_req),
        .apb_rsp_i(hub_apb_rsp)
    );
  end else begin : g_apb_edge
    ori_apb_if_adapter #(
        .AddrW    (32),
        .apb_req_t(ori_edge_types_pkg::apb_req_t),
        .apb_rsp_t(ori_edge_types_pkg::apb_rsp_t)
    ) u_adapter (
        .bus      (apb_if),
        .apb_req_o(edge_apb_req),
        .apb_rsp_i(edge_apb_rsp)
    );
  end

  for (genvar m = 0; m < NumMi; m++) begin : g_mi
    localparam int unsigned Ep = ep_of(1'b1, m);
    localparam bit Lite = lite_of(1'b1, m);

    ori_axi_if u_if (
        .clk_i (clk_ep[Ep]),
        .rst_ni(rst_ep_n[Ep])
    );

    initial mi_vif[m] = u_if;

    if (IsHub) begin : g_hub
      ori_axi_if_req_adapter #(
          .AddrW    (AddrW),
          .DataW    (DataW),
          .IdW      (IdW),
          .UserW    (UserW),
          .axi_req_t(ori_hub_types_pkg::axi_req_t),
          .axi_rsp_t(ori_hub_types_pkg::axi_rsp_t)
      ) u_adapter (
          .bus      (u_if),
          .axi_req_o(hub_mi_req[m]),
          .axi_rsp_i(hub_mi_rsp[m])
      );
    end else begin : g_edge
      ori_axi_if_req_adapter #(
          .AddrW    (AddrW),
          .DataW    (DataW),
          .IdW      (IdW),
          .UserW    (UserW),
          .axi_req_t(ori_edge_types_pkg::axi_req_t),
          .axi_rsp_t(ori_edge_types_pkg::axi_rsp_t)
      ) u_adapter (
          .bus      (u_if),
          .axi_req_o(edge_mi_req[m]),
          .axi_rsp_i(edge_mi_rsp[m])
      );
    end

    ori_axi_checker #(
        .AddrW     (AddrW),
        .DataW     (DataW),
        .IdW       (IdW),
        .UserW     (UserW),
        .Lite      (Lite),
        .CheckBurst(1'b0)
    ) u_checker (
        .clk_i   (clk_ep[Ep]),
        .rst_ni  (rst_ep_n[Ep]),
        .aw_valid(u_if.aw_valid),
        .aw_ready(u_if.aw_ready),
        .aw_id   (u_if.aw_id[IdW-1:0]),
        .aw_addr (u_if.aw_addr[AddrW-1:0]),
        .aw_len  (u_if.aw_len),
        .aw_size (u_if.aw_size),
        .aw_burst(u_if.aw_burst),
        .aw_cache(u_if.aw_cache),
        .aw_prot (u_if.aw_prot),
        .aw_user (u_if.aw_user[UserW-1:0]),
        .w_valid (u_if.w_valid),
        .w_ready (u_if.w_ready),
        .w_data  (u_if.w_data[DataW-1:0]),
        .w_strb  (u_if.w_strb[StrbW-1:0]),
        .w_last  (u_if.w_last),
        .w_user  (u_if.w_user[UserW-1:0]),
        .b_valid (u_if.b_valid),
        .b_ready (u_if.b_ready),
        .b_id    (u_if.b_id[IdW-1:0]),
        .b_resp  (u_if.b_resp),
        .b_user  (u_if.b_user[UserW-1:0]),
        .ar_valid(u_if.ar_valid),
        .ar_ready(u_if.ar_ready),
        .ar_id   (u_if.ar_id[IdW-1:0]),
        .ar_addr (u_if.ar_addr[AddrW-1:0]),
        .ar_len  (u_if.ar_len),
        .ar_size (u_if.ar_size),
        .ar_burst(u_if.ar_burst),
        .ar_cache(u_if.ar_cache),
        .ar_prot (u_if.ar_prot),
        .ar_user (u_if.ar_user[UserW-1:0]),
        .r_valid (u_if.r_valid),
        .r_ready (u_if.r_ready),
        .r_id    (u_if.r_id[IdW-1:0]),
        .r_data  (u_if.r_data[DataW-1:0]),
        .r_resp  (u_if.r_resp),
        .r_last  (u_if.r_last),
        .r_user  (u_if.r_user[UserW-1:0])
    );
  end

  for (genvar s = 0; s < NumSi; s++) begin : g_si
    localparam int unsigned Ep = ep_of(1'b0, s);
    localparam bit Lite = lite_of(1'b0, s);

    ori_axi_if u_if (
        .clk_i (clk_ep[Ep]),
        .rst_ni(rst_ep_n[Ep])
    );

    initial si_vif[s] = u_if;

    if (IsHub) begin : g_hub
      ori_axi_if_rsp_adapter #(
          .AddrW    (AddrW),
          .DataW    (DataW),
          .IdW      (IdW),
          .UserW    (UserW),
          .axi_req_t(ori_hub_types_pkg::axi_req_t),
          .axi_rsp_t(ori_hub_types_pkg::axi_rsp_t)
      ) u_adapter (
          .bus      (u_if),
          .axi_req_i(hub_si_req[s]),
          .axi_rsp_o(hub_si_rsp[s])
      );
    end else begin : g_edge
      ori_axi_if_rsp_adapter #(
          .AddrW    (AddrW),
          .DataW    (DataW),
          .IdW      (IdW),
          .UserW    (UserW),
          .axi_req_t(ori_edge_types_pkg::axi_req_t),
          .axi_rsp_t(ori_edge_types_pkg::axi_rsp_t)
      ) u_adapter (
          .bus      (u_if),
          .axi_req_i(edge_si_req[s]),
          .axi_rsp_o(edge_si_rsp[s])
      );
    end

    // An AXI4-Lite SI splits each burst into single transfers, all with ID 0: up to 16
    // bursts of 16 beats outstanding.
    ori_axi_checker #(
        .AddrW      (AddrW),
        .DataW      (DataW),
        .IdW        (IdW),
        .UserW      (UserW),
        .Lite       (Lite),
        .MaxOutPerId(Lite ? 256 : 16)
    ) u_checker (
        .clk_i   (clk_ep[Ep]),
        .rst_ni  (rst_ep_n[Ep]),
        .aw_valid(u_if.aw_valid),
        .aw_ready(u_if.aw_ready),
        .aw_id   (u_if.aw_id[IdW-1:0]),
        .aw_addr (u_if.aw_addr[AddrW-1:0]),
        .aw_len  (u_if.aw_len),
        .aw_size (u_if.aw_size),
        .aw_burst(u_if.aw_burst),
        .aw_cache(u_if.aw_cache),
        .aw_prot (u_if.aw_prot),
        .aw_user (u_if.aw_user[UserW-1:0]),
        .w_valid (u_if.w_valid),
        .w_ready (u_if.w_ready),
        .w_data  (u_if.w_data[DataW-1:0]),
        .w_strb  (u_if.w_strb[StrbW-1:0]),
        .w_last  (u_if.w_last),
        .w_user  (u_if.w_user[UserW-1:0]),
        .b_valid (u_if.b_valid),
        .b_ready (u_if.b_ready),
        .b_id    (u_if.b_id[IdW-1:0]),
        .b_resp  (u_if.b_resp),
        .b_user  (u_if.b_user[UserW-1:0]),
        .ar_valid(u_if.ar_valid),
        .ar_ready(u_if.ar_ready),
        .ar_id   (u_if.ar_id[IdW-1:0]),
        .ar_addr (u_if.ar_addr[AddrW-1:0]),
        .ar_len  (u_if.ar_len),
        .ar_size (u_if.ar_size),
        .ar_burst(u_if.ar_burst),
        .ar_cache(u_if.ar_cache),
        .ar_prot (u_if.ar_prot),
        .ar_user (u_if.ar_user[UserW-1:0]),
        .r_valid (u_if.r_valid),
        .r_ready (u_if.r_ready),
        .r_id    (u_if.r_id[IdW-1:0]),
        .r_data  (u_if.r_data[DataW-1:0]),
        .r_resp  (u_if.r_resp),
        .r_last  (u_if.r_last),
        .r_user  (u_if.r_user[UserW-1:0])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Fabric under test, and the link probes of the VC-occupancy coverage (one-hot valid per VC
  // on the endpoint links between the NI flit ports and the routers' Local ports).
  // ------------------------------------------------------------------------------------------
  if (IsHub) begin : g_dut
    ori_noc_hub u_dut (
        .clk_noc_i  (clk_noc),
        .rst_noc_ni (ctl.rst_noc_n),
        .clk_cfg_i  (clk_cfg),
        .rst_cfg_ni (ctl.rst_cfg_n),
        .apb_req_i  (hub_apb_req),
        .apb_rsp_o  (hub_apb_rsp),
        .clk_ep_i   (clk_ep),
        .rst_ep_ni  (rst_ep_n),
        .mi_req_i   (hub_mi_req),
        .mi_rsp_o   (hub_mi_rsp),
        .si_req_o   (hub_si_req),
        .si_rsp_i   (hub_si_rsp),
        .qreq_i     ('0),
        .qack_o     (),
        .scan_mode_i(1'b0),
        .scan_en_i  (1'b0)
    );

    always @(posedge clk_noc) begin
      if (g_cov != null) begin
        for (int e = 0; e < int'(NumEp); e++) begin
          if (u_dut.u_noc.ep_inj_fwd[e].valid != '0)
            g_cov.sample_vc(e, 0, int'(u_dut.u_noc.ep_inj_fwd[e].valid));
          if (u_dut.u_noc.ep_ej_fwd[e].valid != '0)
            g_cov.sample_vc(e, 1, int'(u_dut.u_noc.ep_ej_fwd[e].valid));
        end
      end
    end
  end else begin : g_dut
    ori_noc_edge #(
        .RouteYx(CfgSel == 1)
    ) u_dut (
        .clk_noc_i  (clk_noc),
        .rst_noc_ni (ctl.rst_noc_n),
        .clk_cfg_i  (clk_cfg),
        .rst_cfg_ni (ctl.rst_cfg_n),
        .apb_req_i  (edge_apb_req),
        .apb_rsp_o  (edge_apb_rsp),
        .clk_ep_i   (clk_ep),
        .rst_ep_ni  (rst_ep_n),
        .mi_req_i   (edge_mi_req),
        .mi_rsp_o   (edge_mi_rsp),
        .si_req_o   (edge_si_req),
        .si_rsp_i   (edge_si_rsp),
        .qreq_i     ('0),
        .qack_o     (),
        .scan_mode_i(1'b0),
        .scan_en_i  (1'b0)
    );

    always @(posedge clk_noc) begin
      if (g_cov != null) begin
        for (int e = 0; e < int'(NumEp); e++) begin
          if (u_dut.u_noc.ep_inj_fwd[e].valid != '0)
            g_cov.sample_vc(e, 0, int'(u_dut.u_noc.ep_inj_fwd[e].valid));
          if (u_dut.u_noc.ep_ej_fwd[e].valid != '0)
            g_cov.sample_vc(e, 1, int'(u_dut.u_noc.ep_ej_fwd[e].valid));
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Direct way of the driver's DPI bridge: its register accesses would call these exported
  // tasks, which Verilator requires to complete in zero time, so an APB agent cannot serve
  // them. This bench uses the stepped way only (ori_top_env::drv_call); a call here fails.
  // ------------------------------------------------------------------------------------------
  export "DPI-C" task ori_tb_apb_read;
  export "DPI-C" task ori_tb_apb_write;

  task automatic ori_tb_apb_read(input int addr, output int data);
    $error(
        "driver used the direct register access (read 0x%03h); this bench serves the stepped one",
        addr);
    data = 0;
  endtask

  task automatic ori_tb_apb_write(input int addr, input int data);
    $error("driver used the direct register access (write 0x%03h = 0x%08h); %s", addr, data,
           "this bench serves the stepped one");
  endtask

  // ------------------------------------------------------------------------------------------
  // Test
  // ------------------------------------------------------------------------------------------
  initial begin
    ori_top_cfg       cfg;
    ori_top_base_test test;
    string            name;
    ctl.rst_noc_n = 1'b0;
    ctl.rst_cfg_n = 1'b0;
    ctl.rst_ep_n  = '0;
    #0.001;
    cfg = new(Cfg, int'(CfgSel));
    for (int m = 0; m < int'(NumMi); m++) cfg.mi_vif[m] = mi_vif[m];
    for (int s = 0; s < int'(NumSi); s++) cfg.si_vif[s] = si_vif[s];
    cfg.apb_vif = apb_if;
    cfg.ctl_vif = ctl;
    if (!$value$plusargs("top_test=%s", name)) name = IsHub ? "top_hub" : "top_random_edge";
    test = make_test(name, cfg);
    if (test == null) begin
      $error("unknown test %s", name);
      $display("TEST FAILED");
      $finish;
    end
    $display("%0t test %s on configuration %0d", $time, name, CfgSel);
    test.run();
  end

  initial begin
    longint unsigned timeout_us;
    timeout_us = 3000;
    void'($value$plusargs("top_timeout_us=%d", timeout_us));
    #(timeout_us * 1000.0);
    $error("watchdog: %0d us of simulated time without an end of test", timeout_us);
    $display("TEST FAILED");
    $finish;
  end

endmodule
