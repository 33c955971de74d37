// ori_tb_cdc_axi_pkg: AXI bundles of the edge-compute configuration, the flat widths of its
// five channels and the WLAST bit of a flat W beat, and the channel classes of the AXI
// clock-crossing benches.
`include "ori_axi_typedef.svh"

package ori_tb_cdc_axi_pkg;
  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::EdgeCfg;

  `ORI_TYPEDEF_AXI(tb_axi, Cfg.axi_addr_w, Cfg.axi_data_w, Cfg.axi_id_w, Cfg.axi_user_w)

  localparam int unsigned AwW = $bits(tb_axi_aw_chan_t);
  localparam int unsigned WW = $bits(tb_axi_w_chan_t);
  localparam int unsigned BW = $bits(tb_axi_b_chan_t);
  localparam int unsigned ArW = $bits(tb_axi_ar_chan_t);
  localparam int unsigned RW = $bits(tb_axi_r_chan_t);
  localparam tb_axi_w_chan_t WLast = '{last: 1'b1, default: '0};
  localparam logic [WW-1:0] WLastMask = WW'(WLast);

  `include "ori_tb_cdc_chan_base.svh"
  `include "ori_tb_cdc_chan.svh"
  `include "ori_tb_cdc_wburst_chan.svh"
endpackage
