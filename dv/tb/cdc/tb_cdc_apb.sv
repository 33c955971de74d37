// tb (cdc_apb_*): ori_apb_cdc with the configuration clock at CfgPeriodPs and the NoC clock at
// NocPeriodPs, random start phases; ori_tb_cdc_apb_checker issues NumXfers random APB4 reads
// and writes (back to back and with idle cycles) against its register model on the NoC side,
// which answers with random wait states and pslverr on part of the address space.
`include "ori_apb_typedef.svh"

module tb #(
    parameter int unsigned CfgPeriodPs = 10000,
    parameter int unsigned NocPeriodPs = 2000,
    parameter int unsigned NumXfers    = 3000
);
  import ori_tb_cdc_apb_pkg::*;

  localparam int unsigned AddrW = 32;
  localparam int unsigned DataW = 32;
  localparam int unsigned TimeoutNs = 5_000_000;
  localparam int unsigned MinPhasePs = 100;
  localparam realtime ReleaseSkew = 25ps;

  `ORI_TYPEDEF_APB(tb_apb, AddrW, DataW)

  logic        cfg_clk;
  logic        noc_clk;
  tb_apb_req_t cfg_req;
  tb_apb_rsp_t cfg_rsp;
  tb_apb_req_t noc_req;
  tb_apb_rsp_t noc_rsp;

  initial begin : gen_cfg_clk
    cfg_clk = 1'b0;
    #((MinPhasePs + $urandom_range(CfgPeriodPs)) * 1ps);
    forever #((CfgPeriodPs / 2) * 1ps) cfg_clk = ~cfg_clk;
  end

  initial begin : gen_noc_clk
    noc_clk = 1'b0;
    #((MinPhasePs + $urandom_range(NocPeriodPs)) * 1ps);
    forever #((NocPeriodPs / 2) * 1ps) noc_clk = ~noc_clk;
  end

  ori_tb_cdc_apb_if #(
      .AddrW(AddrW),
      .DataW(DataW)
  ) apb_if (
      .cfg_clk,
      .noc_clk
  );

  always_comb begin
    cfg_req.psel    = apb_if.cfg_psel;
    cfg_req.penable = apb_if.cfg_penable;
    cfg_req.pwrite  = apb_if.cfg_pwrite;
    cfg_req.paddr   = apb_if.cfg_paddr;
    cfg_req.pwdata  = apb_if.cfg_pwdata;
    cfg_req.pstrb   = apb_if.cfg_pstrb;
    cfg_req.pprot   = apb_if.cfg_pprot;
    noc_rsp.pready  = apb_if.noc_pready;
    noc_rsp.prdata  = apb_if.noc_prdata;
    noc_rsp.pslverr = apb_if.noc_pslverr;
  end

  assign apb_if.cfg_pready  = cfg_rsp.pready;
  assign apb_if.cfg_prdata  = cfg_rsp.prdata;
  assign apb_if.cfg_pslverr = cfg_rsp.pslverr;
  assign apb_if.noc_psel    = noc_req.psel;
  assign apb_if.noc_penable = noc_req.penable;
  assign apb_if.noc_pwrite  = noc_req.pwrite;
  assign apb_if.noc_paddr   = noc_req.paddr;
  assign apb_if.noc_pwdata  = noc_req.pwdata;
  assign apb_if.noc_pstrb   = noc_req.pstrb;
  assign apb_if.noc_pprot   = noc_req.pprot;

  ori_apb_cdc #(
      .AddrW    (AddrW),
      .DataW    (DataW),
      .apb_req_t(tb_apb_req_t),
      .apb_rsp_t(tb_apb_rsp_t)
  ) i_dut (
      .cfg_clk_i    (cfg_clk),
      .cfg_rst_ni   (apb_if.cfg_rst_n),
      .apb_cfg_req_i(cfg_req),
      .apb_cfg_rsp_o(cfg_rsp),
      .noc_clk_i    (noc_clk),
      .noc_rst_ni   (apb_if.noc_rst_n),
      .apb_noc_req_o(noc_req),
      .apb_noc_rsp_i(noc_rsp)
  );

  initial begin : test
    ori_tb_cdc_apb_checker #(AddrW, DataW) apb_checker;
    bit                                    finished;
    finished = 1'b0;
    apb_checker =
        new(apb_if, $sformatf("cdc_apb_%0d_%0d", 1_000_000 / CfgPeriodPs, 1_000_000 / NocPeriodPs));
    fork
      begin
        // Each domain's reset falls before the first edge and is released synchronously.
        apb_if.cfg_rst_n = 1'b1;
        apb_if.noc_rst_n = 1'b1;
        #1ps;
        apb_if.cfg_rst_n = 1'b0;
        apb_if.noc_rst_n = 1'b0;
        fork
          begin
            repeat (3) @(posedge cfg_clk);
            #(ReleaseSkew);
            apb_if.cfg_rst_n = 1'b1;
          end
          begin
            repeat (3) @(posedge noc_clk);
            #(ReleaseSkew);
            apb_if.noc_rst_n = 1'b1;
          end
        join_none
        apb_checker.run(NumXfers);
        finished = 1'b1;
      end
      begin
        #(TimeoutNs * 1ns);
        $error("watchdog: the APB CDC test did not finish within %0d ns", TimeoutNs);
      end
    join_any
    ori_tb_util_pkg::ori_tb_finish(apb_checker.errors + (finished ? 0 : 1));
  end
endmodule
