// fakeregfile_128x64: simulation model of the ASAP7 platform's register file of 128 words of 64
// bits (ori_fakeregfile_model, which gives the liberty timing and the behaviour modelled).
// The module bears the macro's name and ports, so that the instance ori_tech_ram_2p_tiles
// makes binds to the macro in synthesis and to this model in simulation.

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  ori_fakeregfile_model #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
