// fakeram7_128x64: simulation model of the ASAP7 platform's one-port SRAM of 128 words of 64
// bits (ori_fakeram7_model, which gives the liberty timing and the behaviour modelled).
// The module bears the macro's name and ports, so that the instance ori_tech_ram_1p_tiles
// makes binds to the macro in synthesis and to this model in simulation.

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  ori_fakeram7_model #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
