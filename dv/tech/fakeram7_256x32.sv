// fakeram7_256x32: simulation model of the ASAP7 platform's one-port SRAM of 256 words of 32
// bits (ori_fakeram7_model, which gives the liberty timing and the behaviour modelled).
// The module bears the macro's name and ports, so that the instance ori_tech_ram_1p_tiles
// makes binds to the macro in synthesis and to this model in simulation.

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  ori_fakeram7_model #(
      .Depth(256),
      .Width(32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
