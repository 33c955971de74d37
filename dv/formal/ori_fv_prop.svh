// ori_fv_prop.svh: one property, written once, for a formal harness and its simulation bench.
//   `ORI_FV_ASSERT(name, clk, en, expr)  assertion
//   `ORI_FV_ASSUME(name, clk, en, expr)  assumption in the formal harness (a rule of the
//                                        block's environment), assertion in simulation, so
//                                        that the bench must keep it
//   `ORI_FV_RESET_FIRST(clk, rst_n)      formal harness only: reset in the first cycle (init_q
//                                        is the harness's only register with an initial value,
//                                        the formal initial state)
// With FORMAL (SymbiYosys through Yosys read_slang, which takes immediate assertions): an
// immediate assertion or assumption in an always_comb block, checked in every state with en
// high. Otherwise: a concurrent assertion sampled at posedge clk, disabled while en is low.
`ifndef ORI_FV_PROP_SVH
`define ORI_FV_PROP_SVH

`ifdef FORMAL
`define ORI_FV_ASSERT(name, clk, en, expr) \
  always_comb begin                        \
    if (en) begin                          \
      name : assert (expr);                \
    end                                    \
  end
`define ORI_FV_ASSUME(name, clk, en, expr) \
  always_comb begin                        \
    if (en) begin                          \
      name : assume (expr);                \
    end                                    \
  end
`define ORI_FV_RESET_FIRST(clk, rst_n)       \
  logic init_q = 1'b1;                         \
  always_ff @(posedge clk) init_q <= 1'b0;     \
  always_comb if (init_q) assume (!(rst_n));
`else
`define ORI_FV_ASSERT(name, clk, en, expr) \
  name : assert property (@(posedge clk) disable iff (!(en)) (expr));
`define ORI_FV_ASSUME(name, clk, en, expr) \
  name : assert property (@(posedge clk) disable iff (!(en)) (expr));
`endif

`endif
