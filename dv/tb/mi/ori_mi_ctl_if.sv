// ori_mi_ctl_if: reset control of the MI bench. The test drives rst_n (active low, applied
// asynchronously, released after a rising edge); tb.sv connects it to the MI and the agents.
interface ori_mi_ctl_if (
    input logic clk_i
);

  logic rst_n;

endinterface
