// ori_link_if: one registered link direction pair as the testbench sees it (flit document,
// "Link"): forward {flit, one-hot0 valid per VC} from the sender, backward {credit per VC} from
// the receiver. The flit is a flit vector (ori_tb_flit_pkg) with the configuration's layout in
// its low bits; the testbench top maps it onto the design's link_fwd_t / link_bwd_t.
// cycle counts rising clock edges: after edge n it reads n. A value driven with a nonblocking
// assignment at edge n is visible in cycle n; a value sampled at edge n was visible in cycle
// n - 1, which is what cycle reads in the active region of edge n.
// rst_ni is carried for the agents, which read it through the virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_link_if (
    input logic clk_i,
    input logic rst_ni
);
  import ori_tb_flit_pkg::*;

  flit_vec_t                   flit;
  logic            [NumVc-1:0] valid;
  logic            [NumVc-1:0] credit;
  longint unsigned             cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
