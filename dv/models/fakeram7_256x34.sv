// Simulation model of the ASAP7 fakeram7_256x34 SRAM macro, with the pins of its LEF.
module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input logic [7:0] addr_in,
    input logic we_in,
    input logic [33:0] wd_in,
    input logic clk,
    input logic ce_in
);

  mxl_macro_sp_model #(
      .Depth(256),
      .Width(34)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
