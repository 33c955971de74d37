// ori_apb_typedef.svh: typedef macros for APB4 request and response bundles.
//
//   `ORI_TYPEDEF_APB(ori_apb, AddrW, DataW) declares
//     ori_apb_req_t (manager to subordinate: psel, penable, pwrite, paddr, pwdata, pstrb,
//     pprot) and ori_apb_rsp_t (subordinate to manager: pready, prdata, pslverr).
`ifndef ORI_APB_TYPEDEF_SVH
`define ORI_APB_TYPEDEF_SVH

`define ORI_TYPEDEF_APB(prefix, addr_w, data_w)                                          \
  typedef struct packed {                                                                \
    logic                  psel;                                                         \
    logic                  penable;                                                      \
    logic                  pwrite;                                                       \
    logic [(addr_w)-1:0]   paddr;                                                        \
    logic [(data_w)-1:0]   pwdata;                                                       \
    logic [(data_w)/8-1:0] pstrb;                                                        \
    logic [2:0]            pprot;                                                        \
  } prefix``_req_t;                                                                      \
  typedef struct packed {                                                                \
    logic                  pready;                                                       \
    logic [(data_w)-1:0]   prdata;                                                       \
    logic                  pslverr;                                                      \
  } prefix``_rsp_t;

`endif
