// ori_axi_if_map.svh: the signals of an address channel (AW or AR) of ori_axi_if and their
// map to and from a configuration's ORI_TYPEDEF_AXI request struct, written once for both
// channels and both directions. An adapter names its interface bus and defines IdW, AddrW and
// UserW; the narrow struct fields take the low bits of the interface's widest fields.
//   `ORI_AXI_IF_AX_DECL(ch)     declares the interface's signals ch_valid, ch_ready, ch_id ...
//   `ORI_AXI_IF_TO_AX(req, ch)  drives req.ch_valid and req.ch.* from bus.ch_*
//   `ORI_AXI_AX_TO_IF(req, ch)  drives bus.ch_* from req.ch_valid and req.ch.*
`ifndef ORI_AXI_IF_MAP_SVH
`define ORI_AXI_IF_MAP_SVH

`define ORI_AXI_IF_AX_DECL(ch)                 \
  logic                ``ch``_valid;          \
  logic                ``ch``_ready;          \
  logic [  MaxIdW-1:0] ``ch``_id;             \
  logic [MaxAddrW-1:0] ``ch``_addr;           \
  logic [         7:0] ``ch``_len;            \
  logic [         2:0] ``ch``_size;           \
  logic [         1:0] ``ch``_burst;          \
  logic                ``ch``_lock;           \
  logic [         3:0] ``ch``_cache;          \
  logic [         2:0] ``ch``_prot;           \
  logic [         3:0] ``ch``_qos;            \
  logic [         3:0] ``ch``_region;         \
  logic [MaxUserW-1:0] ``ch``_user;

`define ORI_AXI_IF_TO_AX(req, ch)                        \
  assign req.``ch``_valid  = bus.``ch``_valid;           \
  assign req.ch.id         = bus.``ch``_id[IdW-1:0];     \
  assign req.ch.addr       = bus.``ch``_addr[AddrW-1:0]; \
  assign req.ch.len        = bus.``ch``_len;             \
  assign req.ch.size       = bus.``ch``_size;            \
  assign req.ch.burst      = bus.``ch``_burst;           \
  assign req.ch.lock       = bus.``ch``_lock;            \
  assign req.ch.cache      = bus.``ch``_cache;           \
  assign req.ch.prot       = bus.``ch``_prot;            \
  assign req.ch.qos        = bus.``ch``_qos;             \
  assign req.ch.region     = bus.``ch``_region;          \
  assign req.ch.user       = bus.``ch``_user[UserW-1:0];

`define ORI_AXI_AX_TO_IF(req, ch)                              \
  assign bus.``ch``_valid  = req.``ch``_valid;                 \
  assign bus.``ch``_id     = bus.MaxIdW'(req.ch.id);           \
  assign bus.``ch``_addr   = bus.MaxAddrW'(req.ch.addr);       \
  assign bus.``ch``_len    = req.ch.len;                       \
  assign bus.``ch``_size   = req.ch.size;                      \
  assign bus.``ch``_burst  = req.ch.burst;                     \
  assign bus.``ch``_lock   = req.ch.lock;                      \
  assign bus.``ch``_cache  = req.ch.cache;                     \
  assign bus.``ch``_prot   = req.ch.prot;                      \
  assign bus.``ch``_qos    = req.ch.qos;                       \
  assign bus.``ch``_region = req.ch.region;                    \
  assign bus.``ch``_user   = bus.MaxUserW'(req.ch.user);

`endif
