// ori_axi_if: AXI4 (and AXI4-Lite) channel bundle for the class-based AXI agents
// (ori_axi_agent_pkg). Fields are sized to the largest legal configuration (MaxAddrW, MaxDataW,
// MaxIdW, MaxUserW); ori_axi_if_req_adapter and ori_axi_if_rsp_adapter map them onto a
// configuration's ORI_TYPEDEF_AXI request and response structs, low bits first.
// AXI5 poison and data check (architecture, "AXI5 poison and data check"): w_poison and
// r_poison (one bit per 64 data bits, MaxPoisonW), w_datachk and r_datachk (odd parity per
// data byte), aw_addrchk and ar_addrchk (odd parity per address byte). Whether an interface
// carries them is a parameter of its adapter and a flag (axi5) of its agents; without them
// the adapters leave the fabric's fields tied and the agents drive and check none of them.
// A transfer takes place on a channel in a cycle with valid and ready both high, sampled at
// the rising edge that ends the cycle. cycle counts rising clock edges from time zero.
`include "ori_axi_if_map.svh"

interface ori_axi_if (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned MaxAddrW = 64;
  localparam int unsigned MaxDataW = 128;
  localparam int unsigned MaxStrbW = MaxDataW / 8;
  localparam int unsigned MaxIdW = 16;
  localparam int unsigned MaxUserW = 8;
  localparam int unsigned MaxPoisonW = MaxDataW / 64;
  localparam int unsigned MaxAddrChkW = MaxAddrW / 8;

  // Write address
  `ORI_AXI_IF_AX_DECL(aw)
  // Write data
  logic                  w_valid;
  logic                  w_ready;
  logic [  MaxDataW-1:0] w_data;
  logic [  MaxStrbW-1:0] w_strb;
  logic                  w_last;
  logic [  MaxUserW-1:0] w_user;
  logic [MaxPoisonW-1:0] w_poison;
  logic [  MaxStrbW-1:0] w_datachk;
  // Write response
  logic                  b_valid;
  logic                  b_ready;
  logic [    MaxIdW-1:0] b_id;
  logic [           1:0] b_resp;
  logic [  MaxUserW-1:0] b_user;
  // Read address
  `ORI_AXI_IF_AX_DECL(ar)
  // Read data
  logic                          r_valid;
  logic                          r_ready;
  logic        [     MaxIdW-1:0] r_id;
  logic        [   MaxDataW-1:0] r_data;
  logic        [            1:0] r_resp;
  logic                          r_last;
  logic        [   MaxUserW-1:0] r_user;
  logic        [ MaxPoisonW-1:0] r_poison;
  logic        [   MaxStrbW-1:0] r_datachk;
  // Address checks of both address channels
  logic        [MaxAddrChkW-1:0] aw_addrchk;
  logic        [MaxAddrChkW-1:0] ar_addrchk;

  int unsigned                   cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
