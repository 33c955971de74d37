// ori_fakeregfile_model: simulation model of the ASAP7 platform's register-file macros
// fakeregfile_<Depth>x<Width> (one write port, one read port), written from their liberty
// descriptions; the named models (fakeregfile_<D>x<W>.sv) instantiate it. Simulation only
// (ORI_MACRO_MODELS); synthesis takes the macros from their liberty and LEF views.
// Liberty: write port on wclk (wen_in, waddr_in, wdata_in, wmask_in sampled at its rising
// edge), read port on rclk (ren_in, raddr_in sampled at its rising edge); setup and hold
// 50 ps, minimum period 157 ps; rdata_out changes 218 ps after the rising edge of rclk (one
// corner, the same at WC and BC). wmask_in is a per-bit write mask (1 writes the bit, the
// polarity the liberty does not state; ori_tech_ram_2p_tiles drives all ones).
// Not given by the liberty, and therefore unknown in this model (random under Verilator's
// --x-assign unique): rdata_out after an rclk edge without ren_in, and a read of the word
// written at the same edge. The collision check compares the two ports at the rclk edge and
// so assumes one clock on both ports, as ori_tech_ram_2p_tiles connects them. Delays are not
// modelled: outputs change at the edge.
`include "ori_assert.svh"

module ori_fakeregfile_model #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     wen_in,    // write enable, active high
    input  logic [$clog2(Depth)-1:0] waddr_in,
    input  logic [        Width-1:0] wdata_in,
    input  logic [        Width-1:0] wmask_in,  // 1: write the bit
    input  logic                     ren_in,    // read enable, active high
    input  logic [$clog2(Depth)-1:0] raddr_in,
    output logic [        Width-1:0] rdata_out  // after a read edge: the addressed word
);

  logic [Width-1:0] mem_q     [Depth];
  logic [Width-1:0] rdata_q;
  logic             collision;

  assign collision = wen_in && (waddr_in == raddr_in);

  always_ff @(posedge wclk) begin : mem_write
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin : mem_read
    if (ren_in && !collision) begin
      rdata_q <= mem_q[raddr_in];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_out = rdata_q;

  `ORI_ASSERT_KNOWN(WenKnown, wen_in, wclk, 1'b1)
  `ORI_ASSERT_KNOWN(RenKnown, ren_in, rclk, 1'b1)
  `ORI_ASSERT(WaddrKnown, wen_in |-> !$isunknown(waddr_in), wclk, 1'b1)
  `ORI_ASSERT(RaddrKnown, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)

endmodule
