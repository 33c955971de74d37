// ori_fakeram7_model: simulation model of the ASAP7 platform's one-port SRAM macros
// fakeram7_<Depth>x<Width>, written from their liberty descriptions; the named models
// (fakeram7_<D>x<W>.sv) instantiate it. Simulation only (ORI_MACRO_MODELS); synthesis takes
// the macros from their liberty and LEF views.
// Liberty: one clock clk; ce_in, we_in, addr_in and wd_in are sampled at the rising edge
// (setup and hold 50 ps, minimum period 157 ps); rd_out changes 218 ps after the rising edge
// (clock to output, one corner, the same at WC and BC). The power conditions name we_in high a
// write; there is no write mask. The liberty gives no value of rd_out after a write edge or
// an edge without ce_in, so this model makes it unknown (random under Verilator's
// --x-assign unique) after every edge that is not a read: a user must keep the read word
// itself. Delays are not modelled: outputs change at the edge.
// Assertions: control inputs known at every edge, address known at every access.
`include "ori_assert.svh"

module ori_fakeram7_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,    // chip enable, active high
    input  logic                     we_in,    // 1: write, 0: read (with ce_in)
    input  logic [$clog2(Depth)-1:0] addr_in,
    input  logic [        Width-1:0] wd_in,
    output logic [        Width-1:0] rd_out    // after a read edge: the addressed word
);

  logic [Width-1:0] mem_q    [Depth];
  logic [Width-1:0] rd_out_q;

  always_ff @(posedge clk) begin : mem_write
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin : mem_read
    if (ce_in && !we_in) begin
      rd_out_q <= mem_q[addr_in];
    end else begin
      rd_out_q <= 'x;
    end
  end

  assign rd_out = rd_out_q;

  `ORI_ASSERT_KNOWN(CeKnown, ce_in, clk, 1'b1)
  `ORI_ASSERT(WeKnown, ce_in |-> !$isunknown(we_in), clk, 1'b1)
  `ORI_ASSERT(AddrKnown, ce_in |-> !$isunknown(addr_in), clk, 1'b1)

endmodule
