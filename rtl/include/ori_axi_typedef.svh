// ori_axi_typedef.svh: typedef macros for AXI4 channel bundles. AXI4-Lite interfaces use the
// same bundles; the fields that AXI4-Lite lacks are ignored on input and tied on output.
// AXI5 extension fields (architecture, "AXI5 poison and data check"): w.poison and r.poison,
// one bit per 64 data bits (at least one); w.datachk and r.datachk, one odd-parity bit per
// data byte; aw.addrchk and ar.addrchk, one odd-parity bit per address byte. An interface
// without the AXI5 extensions ties them on output and ignores them on input.
//
//   `ORI_TYPEDEF_AXI(ori_axi, AddrW, DataW, IdW, UserW) declares
//     ori_axi_aw_chan_t, ori_axi_w_chan_t, ori_axi_b_chan_t, ori_axi_ar_chan_t,
//     ori_axi_r_chan_t, ori_axi_req_t (manager to subordinate) and ori_axi_rsp_t (back).
`ifndef ORI_AXI_TYPEDEF_SVH
`define ORI_AXI_TYPEDEF_SVH

`define ORI_TYPEDEF_AXI(prefix, addr_w, data_w, id_w, user_w)                            \
  typedef struct packed {                                                                \
    logic [(id_w)-1:0]     id;                                                           \
    logic [(addr_w)-1:0]   addr;                                                         \
    logic [7:0]            len;                                                          \
    logic [2:0]            size;                                                         \
    logic [1:0]            burst;                                                        \
    logic                  lock;                                                         \
    logic [3:0]            cache;                                                        \
    logic [2:0]            prot;                                                         \
    logic [3:0]            qos;                                                          \
    logic [3:0]            region;                                                       \
    logic [(user_w)-1:0]   user;                                                         \
    logic [((addr_w)+7)/8-1:0] addrchk;                                                  \
  } prefix``_aw_chan_t;                                                                  \
  typedef struct packed {                                                                \
    logic [(data_w)-1:0]   data;                                                         \
    logic [(data_w)/8-1:0] strb;                                                         \
    logic                  last;                                                         \
    logic [(user_w)-1:0]   user;                                                         \
    logic [((data_w)+63)/64-1:0] poison;                                                 \
    logic [(data_w)/8-1:0] datachk;                                                      \
  } prefix``_w_chan_t;                                                                   \
  typedef struct packed {                                                                \
    logic [(id_w)-1:0]     id;                                                           \
    logic [1:0]            resp;                                                         \
    logic [(user_w)-1:0]   user;                                                         \
  } prefix``_b_chan_t;                                                                   \
  typedef struct packed {                                                                \
    logic [(id_w)-1:0]     id;                                                           \
    logic [(addr_w)-1:0]   addr;                                                         \
    logic [7:0]            len;                                                          \
    logic [2:0]            size;                                                         \
    logic [1:0]            burst;                                                        \
    logic                  lock;                                                         \
    logic [3:0]            cache;                                                        \
    logic [2:0]            prot;                                                         \
    logic [3:0]            qos;                                                          \
    logic [3:0]            region;                                                       \
    logic [(user_w)-1:0]   user;                                                         \
    logic [((addr_w)+7)/8-1:0] addrchk;                                                  \
  } prefix``_ar_chan_t;                                                                  \
  typedef struct packed {                                                                \
    logic [(id_w)-1:0]     id;                                                           \
    logic [(data_w)-1:0]   data;                                                         \
    logic [1:0]            resp;                                                         \
    logic                  last;                                                         \
    logic [(user_w)-1:0]   user;                                                         \
    logic [((data_w)+63)/64-1:0] poison;                                                 \
    logic [(data_w)/8-1:0] datachk;                                                      \
  } prefix``_r_chan_t;                                                                   \
  typedef struct packed {                                                                \
    prefix``_aw_chan_t     aw;                                                           \
    logic                  aw_valid;                                                     \
    prefix``_w_chan_t      w;                                                            \
    logic                  w_valid;                                                      \
    logic                  b_ready;                                                      \
    prefix``_ar_chan_t     ar;                                                           \
    logic                  ar_valid;                                                     \
    logic                  r_ready;                                                      \
  } prefix``_req_t;                                                                      \
  typedef struct packed {                                                                \
    logic                  aw_ready;                                                     \
    logic                  ar_ready;                                                     \
    logic                  w_ready;                                                      \
    prefix``_b_chan_t      b;                                                            \
    logic                  b_valid;                                                      \
    prefix``_r_chan_t      r;                                                            \
    logic                  r_valid;                                                      \
  } prefix``_rsp_t;

`endif
