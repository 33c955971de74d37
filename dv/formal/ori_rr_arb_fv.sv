// ori_rr_arb_fv: SymbiYosys harness of ori_rr_arb. Every input is free; the only assumption is
// a reset in the first cycle. The properties and their pointer model are those of
// ori_rr_arb_sva_chk. The arbiter and the checker are instantiated once, here, for the proof
// (FORMAL: immediate form) and the simulation benches (concurrent form), so that both check the
// same statements; the outputs give a bench the grants and the checker's largest fairness count
// (zero under FORMAL).
`include "ori_fv_prop.svh"

module ori_rr_arb_fv #(
    parameter  int unsigned NumReq    = 4,
    parameter  int unsigned NumLevels = 1,
    // Derived widths, not set by the instance.
    localparam int unsigned PrioW     = $clog2(NumLevels + 1),
    localparam int unsigned IdxW      = $clog2(NumReq > 1 ? NumReq : 2),
    localparam int unsigned WaitW     = $clog2(NumReq + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [NumReq-1:0]            req_i,
    input  logic [NumReq-1:0][PrioW-1:0] prio_i,
    input  logic                         update_i,
    // Arbiter outputs and checker count
    output logic [NumReq-1:0]            gnt_o,
    output logic [  IdxW-1:0]            gnt_idx_o,
    output logic                         gnt_valid_o,
    output logic [ WaitW-1:0]            max_wait_o
);

  ori_rr_arb #(
      .NumReq   (NumReq),
      .NumLevels(NumLevels)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .req_i,
      .prio_i,
      .update_i,
      .gnt_o,
      .gnt_idx_o,
      .gnt_valid_o
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)
`endif

  ori_rr_arb_sva_chk #(
      .NumReq   (NumReq),
      .NumLevels(NumLevels)
  ) u_chk (
      .clk_i,
      .rst_ni,
      .req_i,
      .prio_i,
      .update_i,
      .gnt_i      (gnt_o),
      .gnt_idx_i  (gnt_idx_o),
      .gnt_valid_i(gnt_valid_o),
      .max_wait_o
  );

endmodule
