// Testbench top for the exclusive monitor, with the tap fields split out.
module tb_excl
  import mxl_pkg::*;
#(
    localparam int unsigned NumSlices = MxlCfg.NumSlices
) (
    input logic clk_i,
    input logic rst_ni,

    // BUILD CONSTANTS
    output logic [15:0] num_slices_o,
    output logic [15:0] num_excl_o,
    output logic [15:0] num_ports_o,
    output logic [15:0] num_ids_o,
    output logic [15:0] line_width_o,

    // TAPS
    input logic [NumSlices-1:0]            tap_valid_i,
    input logic [NumSlices-1:0]            tap_write_i,
    input logic [NumSlices-1:0]            tap_excl_i,
    input logic [NumSlices-1:0][PortW-1:0] tap_port_i,
    input logic [NumSlices-1:0][  IdW-1:0] tap_id_i,
    input logic [    LineW-1:0]            tap_line_i [NumSlices],

    // VERDICTS
    output logic [NumSlices-1:0] verdict_valid_o,
    output logic [NumSlices-1:0] verdict_pass_o
);

  excl_tap_t     tap    [NumSlices];
  excl_verdict_t verdict[NumSlices];

  assign num_slices_o = 16'(MxlCfg.NumSlices);
  assign num_excl_o   = 16'(MxlCfg.NumExcl);
  assign num_ports_o  = 16'(MxlCfg.NumPorts);
  assign num_ids_o    = 16'(MxlCfg.NumIds);
  assign line_width_o = 16'(LineW);

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign tap[s].write      = tap_write_i[s];
    assign tap[s].excl       = tap_excl_i[s];
    assign tap[s].port       = tap_port_i[s];
    assign tap[s].axi_id     = tap_id_i[s];
    assign tap[s].line       = tap_line_i[s];
    assign verdict_pass_o[s] = verdict[s].pass;
  end

  mxl_excl_monitor #(
      .Cfg           (MxlCfg),
      .excl_tap_t    (excl_tap_t),
      .excl_verdict_t(excl_verdict_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tap_valid_i    (tap_valid_i),
      .tap_i          (tap),
      .verdict_valid_o(verdict_valid_o),
      .verdict_o      (verdict)
  );

endmodule
