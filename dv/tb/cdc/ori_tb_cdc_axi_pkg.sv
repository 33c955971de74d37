// ori_tb_cdc_axi_pkg: testbench classes of the AXI clock-crossing tests.
package ori_tb_cdc_axi_pkg;
  `include "ori_tb_cdc_chan_base.svh"
  `include "ori_tb_cdc_chan.svh"
  `include "ori_tb_cdc_wburst_chan.svh"
endpackage
