// ori_assert.svh: assertion macros used by every Oriole-NoC module.
// Concurrent assertions are compiled for simulation and formal only; synthesis defines
// SYNTHESIS (Yosys read_slang, the OpenROAD flow) and sees none of them.
//
//   `ORI_ASSERT(name, prop, clk, rst_n)        assert property, disabled while in reset
//   `ORI_ASSERT_INIT(name, expr)               elaboration-time check (parameters)
//   `ORI_ASSUME(name, prop, clk, rst_n)        assumption for formal, assertion in simulation
//   `ORI_COVER(name, prop, clk, rst_n)         cover property
//   `ORI_ASSERT_ONEHOT0(name, sig, clk, rst_n) at most one bit set
//   `ORI_ASSERT_KNOWN(name, sig, clk, rst_n)   no X or Z out of reset
`ifndef ORI_ASSERT_SVH
`define ORI_ASSERT_SVH

`ifndef SYNTHESIS
`define ORI_ASSERT(name, prop, clk, rst_n)                                               \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop))                   \
    else $error("%m: assertion %s failed", `"name`");
`define ORI_ASSUME(name, prop, clk, rst_n)                                               \
  `ifdef FORMAL                                                                          \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop));                  \
  `else                                                                                  \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop))                   \
    else $error("%m: assumption %s failed", `"name`");                                   \
  `endif
`define ORI_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define ORI_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  `ORI_ASSERT(name, $onehot0(sig), clk, rst_n)
`define ORI_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `ORI_ASSERT(name, !$isunknown(sig), clk, rst_n)
`else
`define ORI_ASSERT(name, prop, clk, rst_n)
`define ORI_ASSUME(name, prop, clk, rst_n)
`define ORI_COVER(name, prop, clk, rst_n)
`define ORI_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define ORI_ASSERT_KNOWN(name, sig, clk, rst_n)
`endif

// Elaboration-time check; kept in synthesis so that an illegal parameter stops every tool.
`define ORI_ASSERT_INIT(name, expr)                                                      \
  if (!(expr)) begin : name                                                              \
    $fatal(1, "%m: parameter check %s failed", `"name`");                                \
  end

`endif
