// ori_typedef.svh: typedef macros for the width-dependent structs of Oriole-NoC.
// Instantiate once per configuration, at the top that owns the configuration, and pass the
// types down as type parameters. Widths come from the ori_pkg functions of the configuration,
// so every module can check $bits() of its type parameters against them at elaboration.
//
//   `ORI_TYPEDEF_NOC(ori, Cfg)  declares ori_hdr_t, ori_flit_t, ori_link_fwd_t, ori_link_bwd_t
//                               and ori_ni_flit_t
//
// ni_flit_t is the unencoded flit at the NI flit port boundary: node is the destination on
// injection and the source on ejection; poison marks a poisoned beat flit on injection (the
// AXI5 poison of the AXI network interface specification) and a poisoned flit on ejection.
// Flit as it travels: {hdr_chk, hdr, pl_chk, payload}. The header codeword is
// {hdr_chk, hdr} and the payload codeword {pl_chk, payload}, data in the low bits.
// Link words (link document, "Link words"): link_fwd_t.lnk = {chk, pre_pl, pre_hdr, gen, seq},
// so the forward control codeword is {lnk, valid}; link_bwd_t.lnk is the backward codeword. With
// cfg.link_retry = 0 each lnk field is one bit, driven 0 and read by nothing; with
// cfg.link_retry = 1 link_bwd_t.credit is driven 0 and read by nothing.
`ifndef ORI_TYPEDEF_SVH
`define ORI_TYPEDEF_SVH

`define ORI_TYPEDEF_NOC(prefix, cfg)                                                     \
  typedef struct packed {                                                                \
    logic                                   head;                                        \
    logic                                   tail;                                        \
    logic                                   poison;                                      \
    logic [ori_pkg::vc_id_w(cfg)-1:0]       vc;                                          \
    logic [ori_pkg::node_w(cfg)-1:0]        dst;                                         \
    logic [ori_pkg::node_w(cfg)-1:0]        src;                                         \
  } prefix``_hdr_t;                                                                      \
  typedef struct packed {                                                                \
    logic [ori_pkg::hdr_chk_w(cfg)-1:0]     hdr_chk;                                     \
    prefix``_hdr_t                          hdr;                                         \
    logic [ori_pkg::pl_chk_w(cfg)-1:0]      pl_chk;                                      \
    logic [(cfg).flit_data_w-1:0]           payload;                                     \
  } prefix``_flit_t;                                                                     \
  typedef struct packed {                                                                \
    logic [ori_pkg::link_fwd_lnk_w(cfg)-1:0] lnk;                                        \
    prefix``_flit_t                         flit;                                        \
    logic [ori_pkg::num_vc(cfg)-1:0]        valid;                                       \
  } prefix``_link_fwd_t;                                                                 \
  typedef struct packed {                                                                \
    logic [ori_pkg::link_bwd_lnk_w(cfg)-1:0] lnk;                                        \
    logic [ori_pkg::num_vc(cfg)-1:0]        credit;                                      \
  } prefix``_link_bwd_t;                                                                 \
  typedef struct packed {                                                                \
    logic                                   head;                                        \
    logic                                   tail;                                        \
    logic                                   poison;                                      \
    logic [ori_pkg::node_w(cfg)-1:0]        node;                                        \
    logic [(cfg).flit_data_w-1:0]           payload;                                     \
  } prefix``_ni_flit_t;

`endif
